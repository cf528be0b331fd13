# Elaborate the synthesis build and check its nets
read_verilog -lib syn/macro_stubs.v
read_slang -DSYNTHESIS -f rtl/yd_pf.f --top yd_pf
hierarchy -check -top yd_pf
proc
flatten
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -noinit

# Map to single-bit cells for syn/check_structure.py
memory
techmap
opt_clean
write_json build/elab/netlist.json
