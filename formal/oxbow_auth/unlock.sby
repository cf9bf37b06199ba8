# Properties (a) and (b) of the specification (section 13) over the whole
# oxbow_auth (formal/oxbow_auth/oxbow_auth_formal_top.sv) with tck_i and
# clk_i free (multiclock: any ratio, either clock stopped), free scan port,
# entropy and resets (all low in the first step; trst_ni AND rst_ni rise
# only while xrst_clk_n is low, the integration rule of the specification's
# section 4, and the helpers that relate the two ends' toggles wait while the
# tck_i end is in reset and the clk_i end not yet cleared), a constant free
# key_i:
# (a) a_open_needs_match: no unlock bit rises unless a matched verdict for a
#     configuration holding its segment came after the last LOAD_CONFIG
#     reached the protocol (refused or not) and after the last reset;
# (b) a_lockout_holds: once LOCKOUT is set it stays set until por_ni, through
#     trst, rst_ni, Test-Logic-Reset and any scan; a_lockout_no_match: no
#     verdict matches in lockout.
# Tasks prove_default, prove_min (SEG_W 1, MAX_FAIL 1, BACKOFF_BASE 1,
# ENTROPY_TIMEOUT 16, RELOCK_ON_TLR 0), prove_max (SEG_W 32, MAX_FAIL 15,
# BACKOFF_BASE 65535, ENTROPY_TIMEOUT 65535).
# Unbounded by k-induction with the harness's helper invariants h_* (toggle
# chain of the command crossing, who owns each phase, the response path holds
# only granted segments), all proved with them.
# SVA twins in simulation: rtl/oxbow_auth/oxbow_auth.sv a_open_needs_match
# (same history, concurrent form) and a_no_match_in_lockout;
# rtl/oxbow_auth/oxbow_auth_guard.sv a_lockout_holds.
# Covers (cover task, MAX_FAIL = 1, BACKOFF_BASE = 1, tck_i and clk_i on the
# same edges): a command refused as busy, a challenge shown, a mismatch
# verdict, lockout, a LOCK held behind a command.
# properties: a_open_needs_match a_lockout_holds a_lockout_no_match
# covers cover: c_refused_busy c_challenge_shown c_verdict_fail c_lockout c_lock_held
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[tasks]
prove_default prove defaults
prove_min prove min
prove_max prove max
cover

[options]
prove: mode prove
prove: depth 4
prove: multiclock on
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
defaults: read_slang -D SYNTHESIS -D FORMAL --top oxbow_auth_formal_top oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_top.sv
min: read_slang -D SYNTHESIS -D FORMAL -G SEG_W=1 -G MAX_FAIL=1 -G BACKOFF_BASE=1 -G ENTROPY_TIMEOUT=16 -G RELOCK_ON_TLR=0 --top oxbow_auth_formal_top oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_top.sv
max: read_slang -D SYNTHESIS -D FORMAL -G SEG_W=32 -G MAX_FAIL=15 -G BACKOFF_BASE=65535 -G ENTROPY_TIMEOUT=65535 --top oxbow_auth_formal_top oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_top.sv
cover: read_slang -D SYNTHESIS -D FORMAL -D OXB_FORMAL_ONE_CLOCK -G MAX_FAIL=1 -G BACKOFF_BASE=1 --top oxbow_auth_formal_top oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_top.sv
prep -top oxbow_auth_formal_top

[files]
rtl/oxbow_auth/oxbow_auth_pkg.sv
rtl/common/oxbow_assert.svh
rtl/common/oxbow_sync_cell.sv
rtl/common/oxbow_rst_sync.sv
rtl/common/oxbow_rst_join.sv
rtl/common/oxbow_xfer.sv
rtl/oxbow_auth/oxbow_auth_present.sv
rtl/oxbow_auth/oxbow_auth_guard.sv
rtl/oxbow_auth/oxbow_auth_protocol.sv
rtl/oxbow_auth/oxbow_auth_xfer.sv
rtl/oxbow_auth/oxbow_auth_tdr.sv
rtl/oxbow_auth/oxbow_auth_unlock.sv
rtl/oxbow_auth/oxbow_auth.sv
formal/oxbow_auth/oxbow_auth_formal_top.sv
