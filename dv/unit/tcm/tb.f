+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_ram_1p.sv
rtl/nvp_tcm_pkg.sv
rtl/nvp_tcm_axi_addr.sv
rtl/nvp_tcm_axi_read.sv
rtl/nvp_tcm_axi_write.sv
rtl/nvp_tcm_axi.sv
rtl/nvp_tcm.sv
dv/unit/tcm/tb_tcm.sv
