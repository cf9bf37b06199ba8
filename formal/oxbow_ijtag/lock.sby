# F1, lock (specification, section 14): a lockable SIB is open at an edge only
# if a key match happened at an Update-DR after the last lock event (trst,
# Test-Logic-Reset, mismatch) and outside lockout. Proved over key_lock and
# the three lockable SIBs in tck_i (oxbow_ijtag_formal_lock) with free
# enables, selects, scan data, segment outputs, key_i and reset after a reset
# in the first step, at most one enable at an edge; by k-induction with the
# harness's helper invariants at the defaults (KEY_W = 64, MAX_FAIL = 3) and
# at the legal extremes KEY_W = 8, MAX_FAIL = 1 and KEY_W = 256, MAX_FAIL = 15,
# and, independently, by abc pdr at the defaults.
# Besides F1 the same tasks prove the key_lock checks against the rules of
# section 7 (lock state, scan output).
# Covers (defaults, fixed key with its upper bits set): unlock after the key
# was shifted in, relock on a mismatch, lockout after MAX_FAIL mismatches, an
# Update-DR in lockout, each lockable SIB open, an Update-DR that tries to
# open a locked SIB, an open SIB closed by a mismatch.
# SVA twins in simulation: tests/oxbow_ijtag/checkers/oxbow_ijtag_net_chk.sv
# a_open_needs_key_match and oxbow_ijtag_key_lock_chk.sv a_unlocked_has_match,
# a_lock_ref, a_so_ref (bound into every oxbow_ijtag_net and key_lock by
# oxbow_ijtag_binds.sv); rtl/oxbow_ijtag/oxbow_ijtag_sib_lock.sv
# a_closed_while_locked, a_no_open_while_locked.
# properties: a_open_needs_key_match a_unlocked_has_match a_lock_ref a_so_ref
# covers cover_default: c_unlock_after_key c_relock_on_mismatch
# covers cover_default: c_lockout_after_max_fail c_update_in_lockout
# covers cover_default: c_mon_open c_ofs_open c_dly_open c_open_attempt_locked
# covers cover_default: c_closed_by_mismatch
# Paths are relative to the repository root (formal/run_formal.sh runs sby there).

[tasks]
prove_default prove defaults
pdr_default pdr defaults
prove_min prove min
prove_max prove max
cover_default cover cdefaults

[options]
pdr: mode prove
prove: mode prove
prove: depth 2
cover: mode cover
# KEY_W = 64: reset, 64 shifts, the compare, then a one-bit scan into a SIB
# and its Update-DR, and a mismatch after it
cover: depth 76

[engines]
prove: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
defaults: read_slang -D SYNTHESIS -D FORMAL --top oxbow_ijtag_formal_lock oxbow_ijtag_pkg.sv oxbow_ijtag_key_lock.sv oxbow_ijtag_sib_lock.sv oxbow_ijtag_key_ref.sv oxbow_ijtag_key_lock_chk.sv oxbow_ijtag_net_chk.sv oxbow_ijtag_formal_lock.sv
min: read_slang -D SYNTHESIS -D FORMAL -G KEY_W=8 -G MAX_FAIL=1 --top oxbow_ijtag_formal_lock oxbow_ijtag_pkg.sv oxbow_ijtag_key_lock.sv oxbow_ijtag_sib_lock.sv oxbow_ijtag_key_ref.sv oxbow_ijtag_key_lock_chk.sv oxbow_ijtag_net_chk.sv oxbow_ijtag_formal_lock.sv
max: read_slang -D SYNTHESIS -D FORMAL -G KEY_W=256 -G MAX_FAIL=15 --top oxbow_ijtag_formal_lock oxbow_ijtag_pkg.sv oxbow_ijtag_key_lock.sv oxbow_ijtag_sib_lock.sv oxbow_ijtag_key_ref.sv oxbow_ijtag_key_lock_chk.sv oxbow_ijtag_net_chk.sv oxbow_ijtag_formal_lock.sv
cdefaults: read_slang -D SYNTHESIS -D FORMAL -D OXB_COVER_KEY --top oxbow_ijtag_formal_lock oxbow_ijtag_pkg.sv oxbow_ijtag_key_lock.sv oxbow_ijtag_sib_lock.sv oxbow_ijtag_key_ref.sv oxbow_ijtag_key_lock_chk.sv oxbow_ijtag_net_chk.sv oxbow_ijtag_formal_lock.sv
prep -top oxbow_ijtag_formal_lock

[files]
rtl/oxbow_ijtag/oxbow_ijtag_pkg.sv
rtl/common/oxbow_assert.svh
rtl/oxbow_ijtag/oxbow_ijtag_key_lock.sv
rtl/oxbow_ijtag/oxbow_ijtag_sib_lock.sv
tests/oxbow_ijtag/checkers/oxbow_ijtag_key_ref.sv
tests/oxbow_ijtag/checkers/oxbow_ijtag_key_lock_chk.sv
tests/oxbow_ijtag/checkers/oxbow_ijtag_net_chk.sv
formal/oxbow_ijtag/oxbow_ijtag_formal_lock.sv
