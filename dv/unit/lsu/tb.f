+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_lsu_pkg.sv
rtl/nvp_ram_1p.sv
rtl/nvp_lsu_agen.sv
rtl/nvp_lsu_check.sv
rtl/nvp_lsu_bankq.sv
rtl/nvp_lsu_return.sv
rtl/nvp_lsu_sbuf.sv
rtl/nvp_lsu_store_done.sv
rtl/nvp_lsu.sv
rtl/nvp_tcm_pkg.sv
rtl/nvp_tcm_axi_addr.sv
rtl/nvp_tcm_axi_read.sv
rtl/nvp_tcm_axi_write.sv
rtl/nvp_tcm_axi.sv
rtl/nvp_tcm.sv
dv/unit/lsu/tb_lsu.sv
