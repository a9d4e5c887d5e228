+define+SYNTHESIS
-f rtl/pa_lib.f
dv/unit/ram_map/pa_macro_models.sv
dv/unit/ram/tb_ram.sv
