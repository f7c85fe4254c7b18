# Harness with interrupts, HALT, ABORT and unit faults, shared by the abort tasks of induction.sby
read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=4 -G Abort=1 -G Traps=1 -I ../../rtl ../../rtl/nvp_pkg.sv ../../rtl/nvp_ram_2p.sv ../../rtl/nvp_issue_queue.sv ../../rtl/nvp_issue_scoreboard.sv ../../rtl/nvp_issue.sv ../../rtl/nvp_age_pick.sv ../../rtl/nvp_vrf_read.sv ../../rtl/nvp_vrf_collect.sv ../../rtl/nvp_vrf_write.sv ../../rtl/nvp_vrf.sv ../../rtl/nvp_trap_commit.sv ../../rtl/nvp_trap_ctrl.sv ../../rtl/nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
prep -top nvp_formal_top

# No other property needs the element address, and nothing ties traps or
# aborts off
chformal -remove c:*ElementGroup c:*InvariantNoTrap c:*InvariantTrapAbort

async2sync
chformal -assert -early
