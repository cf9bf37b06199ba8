#!/usr/bin/env bash
# Draws the mutant lines once: lists the candidate statement lines of the RTL
# units, classes them control or datapath, and draws 15 of each with shuf on a
# fixed random source, printed as the generated columns of mutants.tsv.
set -euo pipefail
cd "$(dirname "$0")/../.."

# Candidates: statement lines of rtl/oxbow_*.sv except the package. Left out:
# comments, declarations, port lists and instance port maps (wiring), assertion
# and cover macros, checker-only code under `ifndef SYNTHESIS, lint sinks of
# unused inputs, generate-time parameter checks, reset-branch headers, and
# lines of punctuation or keywords only. A line is control when the register
# or net it assigns (or, for a condition, any name in it) is a state, counter,
# enable, strobe, flag or handshake of the pattern below; datapath otherwise.
list_candidates() {
  python3 - "$@" <<'PY'
import re, sys
CONTROL = re.compile(r"\b(state_[dq]|busy\w*|stopped\w*|no_ref_[dq]|real_frame_[dq]|free_pend_[dq]"
    r"|free_run\w*|sample_t_[dq]|sample_busy|deadline|accept_sync|start_\w+|slot0_start"
    r"|sync_(rise|prev_q|level|early\w*|missing\w*)|frame_num\w*|frame_o|tb_[dq]"
    r"|in_slot|connect|disconnect|phase|step_(start|idx|cyc)|slot_(cyc|idx)|push(_ofs|_dly|_error)?"
    r"|pop|trim_upd\w*|frame_start|sw_[dq]|dm_en_[dq]|strobe_q|active_[dq]|pending_[dq]"
    r"|ones_[dq]|apply|search_end|found\w*|in_search|in_window|classify_q|count_[dq]|waiting"
    r"|[wr][rd]_ptr_[dq]|head_valid_[dq]|head_kept|full|drop\w*|stored|storage_busy|reload"
    r"|transfer|hold_[dq]|enable_[dq]|rvalid_[dq]|trim_wr|preload_en\w*|status_(d|q|clr)|irq_[dq]"
    r"|update_slot|spare_(set|rise|d|q|clr\w*|event\w*)|release_\w+|meta_q|sync_q|wr_en_i|at_\w+"
    r"|\w*waitrequest\w*|in_finish_window|past_timeout|timeout_[dq]|dly_enabled|finish_seen|error_event\w*"
    r"|any_(one|zero)_[dq]|all_zero_[dq]|result_usable|mag_at_limit)\b")
DECL = re.compile(r"^(logic|localparam|parameter|typedef|input|output|genvar|import|int\b|"
                  r"\w+_[te]\s+\w+\s*[;,])")
KEYWORDS_ONLY = re.compile(r"^(end|begin|else|endcase|endmodule|endfunction|end else begin|"
                           r"else begin|always_comb begin|default: begin|default: ;|"
                           r"[A-Z_0-9]+: begin|[\)\};,\s]*)$")
for path in sys.argv[1:]:
    lines = open(path).read().split("\n")
    in_header = in_inst = in_synth_off = in_typedef = in_sink = in_decl = False
    depth = 0      # open parentheses of a multi-line macro call
    stmt_subject = None
    for num, raw in enumerate(lines, 1):
        code = raw.split("//")[0].strip()
        if not code:
            continue
        if code.startswith("`ifndef SYNTHESIS"):
            in_synth_off = True; continue
        if in_synth_off:
            if code.startswith("`endif"):
                in_synth_off = False
            continue
        if code.startswith("`"):
            depth = code.count("(") - code.count(")")
            continue
        if depth > 0:
            depth += code.count("(") - code.count(")")
            continue
        if re.match(r"^module\b", code):
            in_header = True; continue
        if in_header:
            if code.startswith(");"):
                in_header = False
            continue
        if re.match(r"^(oxbow_\w+)\b", code):
            in_inst = True
        if in_inst:
            if code.startswith(");"):
                in_inst = False
            continue
        if code.startswith("typedef"):
            in_typedef = "}" not in code; continue
        if in_typedef:
            if code.startswith("}"):
                in_typedef = False
            continue
        if re.match(r"^assign\s+unused_\w+", code):
            in_sink = not code.endswith(";"); continue
        if in_sink:
            if code.endswith(";"):
                in_sink = False
            continue
        if re.search(r"begin\s*:\s*g_", code) or "$error" in code:
            continue
        if code.startswith("always_ff") or re.match(r"^if \(!rst_ni\) begin$", code):
            continue
        if in_decl:
            in_decl = not code.endswith(";")
            continue
        if code.startswith("function"):
            continue
        if DECL.match(code):
            in_decl = not code.endswith(";")
            continue
        if KEYWORDS_ONLY.match(code) or code.endswith("'{"):
            continue
        if stmt_subject is None:
            body = re.sub(r"^(unique\s+)?(end\s+else\s+)?", "", code)
            body = re.sub(r"^[A-Z_0-9]+:\s*", "", body)  # case item label
            if re.match(r"^(if|else if|case|for|return)\b", body):
                subject = body
            else:
                lhs = re.match(r"^(assign\s+)?([\w\.\[\]:\-\+\*\s']+?)\s*(<=|=)(?!=)(.*)$", body)
                subject = lhs.group(2) if lhs else body
                # an output port that only forwards a register takes its class
                if lhs and re.search(r"_n?o$", subject):
                    subject += " " + lhs.group(4)
            if path.endswith("oxbow_csr.sv"):
                subject = subject.replace("active_", "cfg_bank_")  # the csr's active bank is data
        else:
            subject = stmt_subject
        cls = "control" if CONTROL.search(subject) else "datapath"
        ends = code.endswith(";") or code.endswith("begin") or code.endswith("end")
        stmt_subject = None if ends else subject
        print(f"{path}\t{num}\t{cls}\t{code}")
PY
}

cand=$(mktemp)
trap 'rm -f "$cand"' EXIT
files=$(ls rtl/oxbow_*.sv | grep -v 'rtl/oxbow_monitor/oxbow_monitor_pkg.sv')
list_candidates $files >"$cand"
# --list prints every candidate with its class, to review the classing
if [ "${1:-}" = "--list" ]; then cat "$cand"; exit 0; fi

echo "# candidates: $(grep -c $'\tcontrol\t' "$cand") control, $(grep -c $'\tdatapath\t' "$cand") datapath"
for cls in control datapath; do
  grep $'\t'"$cls"$'\t' "$cand" | shuf -n 15 --random-source=<(yes oxbow)
done | awk -F'\t' 'BEGIN { OFS = "\t" } { printf "M%02d\t%s\t%s\t%s\t%s\n", NR, $1, $2, $3, $4 }'
