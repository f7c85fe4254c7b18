+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_cmdq_decode.sv
rtl/nvp_cmdq_fifo.sv
rtl/nvp_cmdq_result.sv
rtl/nvp_cmdq_regs.sv
rtl/nvp_cmdq.sv
dv/unit/cmdq/cmdq_model_pkg.sv
dv/unit/cmdq/tb_cmdq.sv
