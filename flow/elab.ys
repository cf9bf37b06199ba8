# Structural elaboration check: read the whole design with the slang front end,
# then fail on latches, combinational loops, undriven or multiply driven nets.
read_slang -D SYNTHESIS -I rtl --top oxbow_monitor -f rtl/oxbow.f
hierarchy -check -top oxbow_monitor
proc
flatten
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
tee -o build/elab/stat.txt stat
