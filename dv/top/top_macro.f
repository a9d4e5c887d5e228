-f dv/top/top.f
dv/unit/ram_map/pa_macro_models.sv
-f dv/checkers/pa_top_chk.f
