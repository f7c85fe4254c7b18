+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_ram_1p.sv
rtl/nvp_loop_seq.sv
rtl/nvp_loop_areg.sv
rtl/nvp_loop_commit.sv
rtl/nvp_loop.sv
dv/unit/loop/loop_model_pkg.sv
dv/unit/loop/tb_loop.sv
