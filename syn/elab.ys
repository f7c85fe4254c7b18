# Whole-design elaboration check of the shipped build
read_slang -DSYNTHESIS -DNVP_USE_MACROS -f rtl/nvp.f --top nvp_top
hierarchy -check -top nvp_top
proc

# latches, combinational loops, conflicting drivers, used nets without a driver
check -assert -nolatches
flatten
opt_expr -mux_undef
opt_clean -purge
check -assert -nolatches

# a top-level output without a driver becomes an $anyseq cell here
setundef -undriven -anyseq o:*
select -assert-none t:$anyseq

# every AXI4 output comes from flops, so no AXI4 input may reach one through
# gates alone
select -assert-none o:s_axi_* %cie* i:s_axi_* %i
