#!/usr/bin/env bash
# Draws the mutant lines of tests/cases/oxbow_monitor/mutants.tsv once, with shuf
# on a seeded random source, from the RTL of a fixed commit, so the draw can be
# repeated: bash tests/mutants/draw_mutants.sh [--list] [commit] [seed].
# Candidates are the statement lines of the seven units (not the package, the
# top-level wiring or rtl/common): no comment, declaration, port list, instance
# port map, assertion or cover macro, unused-input sink, keyword-only line or
# reset-branch header, and only lines whose code text occurs once in the file
# (the table finds a fault's line by its text). Stratified: 3 lines of each
# unit, then lines from the rest of the pool until control and datapath have
# 15 each. Prints 'file line class code' per drawn line.
set -euo pipefail
cd "$(dirname "$0")/../.."
LIST=0
[ "${1:-}" = --list ] && { LIST=1; shift; }
COMMIT=${1:-0e2d48d}
SEED=${2:-oxbow-monitor-1.0}
UNITS="frame_sched afe_switch offset_search delay_readout trim_bank result_path csr"
tmp=$(mktemp -d)
trap 'rm -rf "$tmp"' EXIT

# A line is control when the signal it assigns, or for a condition any signal
# it tests, sequences the work: a state, counter of time, strobe, enable, flag,
# pointer or handshake. Datapath lines compute or move values: codes, results,
# records, trims, configuration and read data, reported counts.
candidates() { # <unit>: 'file line class code' of the unit's candidate lines at COMMIT
  local file=rtl/oxbow_monitor/oxbow_$1.sv
  git show "$COMMIT:$file" >"$tmp/$1.sv"
  python3 - "$file" "$tmp/$1.sv" <<'PY'
import re, sys
CONTROL = re.compile(r"\b(state_[dq]|sync_(prev_q|rise|level|missing_[dq]|early_o|missing_o)|sample_t_[dq]"
    r"|real_frame_[dq]|no_ref_[dq]|free_pend_[dq]|busy_[dq]|free_run_[dq]|stopped_[dq]|sample_busy|deadline"
    r"|accept_sync|start_\w+|slot0_start|tb_[dq]|tb_i\.\w+|frame_o|frame_i\.(busy|stopped|free_run)|slot_sel"
    r"|sw_[dq]|dm_en_[dq]|strobe_q|active_[dq]|pending_[dq]|trial_(bit|set)_[dq]|ones_[dq]|found_\w+"
    r"|any_(one|zero)_[dq]|all_zero_[dq]|classify_q|in_search|in_window|decision|apply|keep|search_end"
    r"|finish_seen|dly_enabled|at_\w+|in_finish_window|past_timeout|result_usable|update_slot|mag_at_limit"
    r"|trim_upd_en|spare_(set|rise|[dq])|push(_ofs|_dly|_error)?|count_[dq]|[wr][rd]_ptr_[dq]|head_valid_[dq]"
    r"|head_kept|waiting|storage_busy|reload|full|drop|stored|pop|drop_pending_[dq]|enable_[dq]|hold_[dq]"
    r"|status_(d|q|clr)|events|irq_[dq]|rvalid_[dq]|transfer|trim_(wr|hit|lanes)|preload_en_[io]"
    r"|drop_cnt_clr_[io]|spare_clr_[io]|avs_(read|write)_i|\w*waitrequest\w*)\b")
DECL = re.compile(r"^(logic|localparam|parameter|input|output|import|int|genvar|\w+_[te]\s+\w+)\b"
                  r"|^assign unused_")
SKIP = re.compile(r"^(function|always_ff|always_comb|for \(genvar|endmodule|endfunction)\b|^(end|begin"
                  r"|else|endcase|end else begin|else begin|default: begin|default: ;|[A-Z_0-9]+: begin"
                  r"|if \(!rst_ni\) begin)$|^[)};,]+$|'\{$")
lines = [re.sub(r"//.*", "", l).strip() for l in open(sys.argv[2]).read().split("\n")]
until, depth, stmt = None, 0, None
for n, c in enumerate(lines, 1):
    if not c:
        continue
    if until:  # inside a skipped block
        until = None if re.search(until, c) else until
        continue
    if depth > 0 or c.startswith("`"):  # a macro call, up to its closing parenthesis
        depth = max(depth, 0) + c.count("(") - c.count(")")
        continue
    if re.match(r"^(module|oxbow_\w+)\b", c):
        until = r"^\);"
    elif re.match(r"^typedef\b.*\{$", c):
        until = r"^\}"
    elif DECL.match(c):
        until = None if c.endswith(";") else r";$"
    if until or DECL.match(c) or SKIP.search(c) or lines.count(c) > 1:
        stmt = None if c.endswith(";") else stmt
        continue
    # The subject: a condition tests its names; an assignment is classed by its
    # target (a struct or array by its name, an output port by its source too),
    # a continuation line by the statement it continues
    body = re.sub(r"^[A-Z_0-9]+: ", "", c)  # case item label
    if re.match(r"^(unique )?(end else )?(if|else if|case|for)\b", body):
        subject = body
    elif stmt:
        subject = stmt
    else:
        target = re.sub(r"^assign\s+", "", re.split(r"<=|=", body)[0]).strip()
        subject = re.split(r"[.\[]", target)[0]
        subject = body if subject.endswith("_o") else subject
    stmt = None if re.search(r"(;|begin|end)$", c) else subject
    if sys.argv[1].endswith("csr.sv"):
        subject = subject.replace("active_", "bank_")  # the csr's active bank holds configuration
    print(f"{sys.argv[1]}\t{n}\t{'control' if CONTROL.search(subject) else 'datapath'}\t{c}")
PY
}

rnd() { openssl enc -aes-256-ctr -pass "pass:$SEED-$1" -nosalt -md sha256 </dev/zero 2>/dev/null; }
for unit in $UNITS; do candidates "$unit"; done >"$tmp/all"
[ "$LIST" = 1 ] && { cat "$tmp/all"; exit 0; }
echo "# commit $COMMIT, seed $SEED: $(grep -c $'\tcontrol\t' "$tmp/all") control and" \
  "$(grep -c $'\tdatapath\t' "$tmp/all") datapath candidates"
# Stage 1: three lines per unit in the unit's shuffled order, a class skipped once it has 15
for unit in $UNITS; do grep -F "oxbow_$unit.sv"$'\t' "$tmp/all" | shuf --random-source=<(rnd "$unit"); done |
  awk -F'\t' 'taken[$1] < 3 && cls[$3] < 15 { taken[$1]++; cls[$3]++; print }' >"$tmp/drawn"
# Stage 2: the rest of the pool in shuffled order until each class has 15
grep -v -x -F -f "$tmp/drawn" "$tmp/all" | shuf --random-source=<(rnd rest) |
  awk -F'\t' -v c="$(grep -c $'\tcontrol\t' "$tmp/drawn")" -v d="$(grep -c $'\tdatapath\t' "$tmp/drawn")" '
    BEGIN { have["control"] = c; have["datapath"] = d } have[$3] < 15 { have[$3]++; print }' >>"$tmp/drawn"
cat "$tmp/drawn"
