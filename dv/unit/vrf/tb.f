+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_ram_2p.sv
rtl/nvp_age_pick.sv
rtl/nvp_vrf_read.sv
rtl/nvp_vrf_collect.sv
rtl/nvp_vrf_write.sv
rtl/nvp_vrf.sv
dv/unit/vrf/tb_vrf.sv
