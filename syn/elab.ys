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

# Same-cycle paths from inputs to outputs. A cone stops at flops and at the
# SRAM macros, which register their read data; without the stop it walks
# through clock and enable pins to every input. prdata_o and pslverr_o follow
# the inputs of the table under "Port timing" in the interface specification,
# so a change to that table must be made here as well.
select -set stop t:$*dff* t:RM_*
select -assert-none o:* o:prdata_o %d o:pslverr_o %d %ci*:@stop i:* %i

select -set prdata_in o:prdata_o %ci*:@stop i:* %i
select -assert-none @prdata_in i:psel_i i:pwrite_i %u i:paddr_i %u %d
select -assert-count 3 @prdata_in

select -set pslverr_in o:pslverr_o %ci*:@stop i:* %i
select -assert-none @pslverr_in i:psel_i i:penable_i %u i:pwrite_i %u i:paddr_i %u i:pstrb_i %u i:pwdata_i %u %d
select -assert-count 6 @pslverr_in

# Reset net. rst_ni goes to the synchronizer flops alone, and neither it nor
# the synchronized reset reaches any pin but an asynchronous flop pin.
select -set sync_flops w:u_reset_sync.* %ci1 t:* %i
select -set reset_nets w:rst_ni w:u_reset_sync.* %u
select -assert-any @sync_flops
select -assert-none w:rst_ni %co1 w:rst_ni %d @sync_flops %d
select -assert-none @reset_nets %co1:-[ALOAD,ARST,CLR,SET] @reset_nets %d @sync_flops %d
select -assert-any w:u_reset_sync.* %co1:+[ALOAD,ARST,CLR,SET] w:u_reset_sync.* %d @sync_flops %d

# nvp_vrf alone: every input pin of the bank macros and wrdone_o come from
# flops of the unit, with no path from an input port. The clock pins are left
# out, and the macros are the liberty black boxes read before this script.
delete A:blackbox %n
read_slang -DSYNTHESIS -DNVP_USE_MACROS -f rtl/nvp.f --top nvp_vrf
hierarchy -check -top nvp_vrf
proc
flatten
opt_expr -mux_undef
opt_clean -purge
select -assert-count 32 t:RM_IHPSG13_2P_64x32_c2
select -set vrf_stop t:$*dff* t:RM_*
select -set vrf_pins t:RM_IHPSG13_2P_64x32_c2 %ci1:-RM_IHPSG13_2P_64x32_c2[A_CLK,B_CLK]
select -assert-any @vrf_pins
select -assert-none @vrf_pins %ci*:@vrf_stop i:* %i
select -assert-none o:wrdone_o %ci*:@vrf_stop i:* %i

# nvp_tcm on its own: no input port reaches a macro input pin through gates
# alone, so every macro pin is driven from flops of the unit. As above, the
# cone from the inputs goes through asynchronous memory read ports and stops
# at flops and macros. The clock is left out, as it reaches every macro pin
# A_CLK directly.
delete =* =A:blackbox %d
read_slang -DSYNTHESIS -DNVP_USE_MACROS -f rtl/nvp.f --top nvp_tcm
hierarchy -check -top nvp_tcm
proc
flatten
opt_expr -mux_bool
opt_clean -purge
select -set tcm_stop t:$*dff* t:RM_*
select -set tcm_cone i:* w:clk_i %d %co*:@tcm_stop
select -assert-count 32 t:RM_IHPSG13_1P_1024x32_c2_bm_bist
select -assert-any @tcm_cone t:$*dff* %i
select -assert-none @tcm_cone t:RM_* %i

# Back from the same pins, the cone up to the flops may hold multiplexers and
# nothing else, and no multiplexer may take an input from another, so each
# pin is a flop or one select between flops whose select lines are flops too.
# opt_expr -mux_bool above turns a multiplexer with a constant 0 or 1 input
# into the AND or OR it stands for, which then fails the first test. A_CLK
# must be clk_i, and the BIST and delay pins must be tied to constants.
select -set tcm_pins t:RM_IHPSG13_1P_1024x32_c2_bm_bist %ci1:-RM_IHPSG13_1P_1024x32_c2_bm_bist[A_CLK]
select -set tcm_drive @tcm_pins %ci*:@tcm_stop
select -set tcm_selects @tcm_pins %ci1 t:$mux t:$pmux %u %i
select -assert-any @tcm_selects
select -assert-none @tcm_drive i:* %i
select -assert-none @tcm_drive t:* %i t:$mux t:$pmux %u t:$*dff* %u t:RM_* %u %d
select -assert-none @tcm_selects %ci1 @tcm_selects %d %ci1 t:* %i t:$*dff* %d
select -assert-count 1 t:RM_IHPSG13_1P_1024x32_c2_bm_bist %ci1:+RM_IHPSG13_1P_1024x32_c2_bm_bist[A_CLK] w:* %i
select -assert-count 1 t:RM_IHPSG13_1P_1024x32_c2_bm_bist %ci1:+RM_IHPSG13_1P_1024x32_c2_bm_bist[A_CLK] w:clk_i %i
select -assert-none t:RM_IHPSG13_1P_1024x32_c2_bm_bist %ci1:+RM_IHPSG13_1P_1024x32_c2_bm_bist[A_DLY,A_BIST_CLK,A_BIST_EN,A_BIST_MEN,A_BIST_WEN,A_BIST_REN,A_BIST_ADDR,A_BIST_DIN,A_BIST_BM] w:* %i

# The reset's assertion is not timed, so it may reach a macro only through
# A_MEN. No flop with an asynchronous clear, set or load may drive any other
# input pin, a select in front of one included. The second test shows that
# the cell types still match the flops behind A_MEN, so that the first one
# cannot pass by matching nothing.
select -set tcm_async t:$adff* t:$aldff* t:$dffsr*
select -set tcm_held t:RM_IHPSG13_1P_1024x32_c2_bm_bist %ci1:-RM_IHPSG13_1P_1024x32_c2_bm_bist[A_CLK,A_MEN]
select -set tcm_enables t:RM_IHPSG13_1P_1024x32_c2_bm_bist %ci1:+RM_IHPSG13_1P_1024x32_c2_bm_bist[A_MEN]
select -assert-none @tcm_held %ci*:@tcm_stop @tcm_async %i
select -assert-any @tcm_enables %ci*:@tcm_stop @tcm_async %i
