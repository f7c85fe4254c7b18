+incdir+rtl
rtl/nvp_pkg.sv
rtl/nvp_issue_queue.sv
rtl/nvp_issue_scoreboard.sv
rtl/nvp_issue.sv
rtl/nvp_trap_commit.sv
rtl/nvp_trap.sv
dv/unit/issue/tb_issue.sv
