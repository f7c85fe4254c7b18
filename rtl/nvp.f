+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_reset_sync.sv
rtl/nvp_ram_1p.sv
rtl/nvp_ram_2p.sv
rtl/nvp_cmdq.sv
rtl/nvp_loop.sv
rtl/nvp_issue.sv
rtl/nvp_vrf.sv
rtl/nvp_mac.sv
rtl/nvp_lsu.sv
rtl/nvp_tcm.sv
rtl/nvp_trap.sv
rtl/nvp_top.sv
