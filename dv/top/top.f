-f rtl/pa_lsr_top.f
dv/top/pa_tb_pkg.sv
dv/top/pa_tb_timing.sv
dv/top/pa_tb_panel.sv
dv/top/pa_tb_axi_mem.sv
dv/top/pa_tb_cpu.sv
dv/top/tb_top.sv
