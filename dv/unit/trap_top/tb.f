-f rtl/nvp.f
dv/unit/trap_top/tb_trap_top.sv
