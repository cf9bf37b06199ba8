# Property (c) of the specification (section 13) on a miter of two oxbow_auth
# copies (formal/oxbow_auth/oxbow_auth_formal_miter.sv) that differ only in
# key_i (two free constants, both programmed: neither all zeros nor all ones)
# and share tck_i and clk_i (free, multiclock), the resets (all low in the
# first step, free afterwards), the scan port and the entropy source: while
# their verdicts (the protocol's verdict_match / verdict_fail pulses) have
# been equal at every clk_i edge, scan_out_o is equal bit for bit
# (a_scan_out_equal), and so are unlock_o and entropy_req_o.
# Tasks prove_default, prove_min (SEG_W 1, MAX_FAIL 1, BACKOFF_BASE 1,
# ENTROPY_TIMEOUT 16, RELOCK_ON_TLR 0), prove_max (SEG_W 32, MAX_FAIL 15,
# BACKOFF_BASE 65535, ENTROPY_TIMEOUT 65535).
# Unbounded by k-induction: the helper invariants h_eq_* (every register
# outside the key path is equal in both copies) are proved with it; the key
# path (SSAK, the cipher's state, key and result registers) is left free, so
# the proof does not evaluate PRESENT.
# SVA twin in simulation: none, a miter of two copies is not a simulation
# property (specification, section 13).
# Covers (cover task, tck_i and clk_i on the same edges): both copies reach
# the same mismatch verdict, and a capture after it.
# properties: a_scan_out_equal a_unlock_equal a_entropy_req_equal
# covers cover: c_same_fail c_capture_after_verdict
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[tasks]
prove_default prove defaults
prove_min prove min
prove_max prove max
cover

[options]
prove: mode prove
prove: depth 3
prove: multiclock on
cover: mode cover
cover: depth 60

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
defaults: read_slang -D SYNTHESIS -D FORMAL --top oxbow_auth_formal_miter oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_miter.sv
min: read_slang -D SYNTHESIS -D FORMAL -G SEG_W=1 -G MAX_FAIL=1 -G BACKOFF_BASE=1 -G ENTROPY_TIMEOUT=16 -G RELOCK_ON_TLR=0 --top oxbow_auth_formal_miter oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_miter.sv
max: read_slang -D SYNTHESIS -D FORMAL -G SEG_W=32 -G MAX_FAIL=15 -G BACKOFF_BASE=65535 -G ENTROPY_TIMEOUT=65535 --top oxbow_auth_formal_miter oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_miter.sv
cover: read_slang -D SYNTHESIS -D FORMAL --top oxbow_auth_formal_miter oxbow_auth_pkg.sv oxbow_sync_cell.sv oxbow_rst_sync.sv oxbow_rst_join.sv oxbow_xfer.sv oxbow_auth_present.sv oxbow_auth_guard.sv oxbow_auth_protocol.sv oxbow_auth_xfer.sv oxbow_auth_tdr.sv oxbow_auth_unlock.sv oxbow_auth.sv oxbow_auth_formal_miter.sv
prep -top oxbow_auth_formal_miter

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
formal/oxbow_auth/oxbow_auth_formal_miter.sv
