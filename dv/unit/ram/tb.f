-f rtl/pa_lib.f
dv/unit/ram/tb_ram.sv
