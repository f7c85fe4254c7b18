+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_cmdq_regs.sv
rtl/nvp_count.sv
dv/unit/count/tb_count.sv
