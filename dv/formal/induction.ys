# Harness with traps tied off, shared by the tasks of induction.sby
read_slang -DSYNTHESIS -DNVP_WINDOW_DEPTH=4 -G Abort=0 -G Traps=0 -I ../../rtl ../../rtl/nvp_pkg.sv ../../rtl/nvp_ram_2p.sv ../../rtl/nvp_issue_queue.sv ../../rtl/nvp_issue_scoreboard.sv ../../rtl/nvp_issue.sv ../../rtl/nvp_age_pick.sv ../../rtl/nvp_vrf_read.sv ../../rtl/nvp_vrf_collect.sv ../../rtl/nvp_vrf_write.sv ../../rtl/nvp_vrf.sv ../../rtl/nvp_trap_commit.sv ../../rtl/nvp_trap_ctrl.sv ../../rtl/nvp_trap.sv nvp_formal_unit.sv nvp_formal_top.sv --top nvp_formal_top
prep -top nvp_formal_top

# Properties that only speak of squashes and element addresses are left out
chformal -remove c:*SquashUnlanded c:*SquashYoungEnd c:*ElementGroup

# Check each property in the cycle it describes rather than one cycle later,
# so that a step of one cycle is a whole induction step
async2sync
chformal -assert -early
