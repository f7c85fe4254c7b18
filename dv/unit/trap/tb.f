+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_cmdq_regs.sv
rtl/nvp_trap_commit.sv
rtl/nvp_trap_ctrl.sv
rtl/nvp_trap.sv
dv/unit/trap/tb_trap.sv
