rtl/pac_pkg.sv
-f rtl/macros/pac_macros.f
rtl/common/pac_ram_sp.sv
rtl/common/pac_ram_1r1w.sv
rtl/common/pac_reset_sync.sv
rtl/pac_key_select.sv
rtl/pac_index_stage.sv
rtl/checkers/pac_ram_checker.sv
rtl/checkers/pac_key_select_checker.sv
rtl/checkers/pac_index_stage_checker.sv
dv/unit/front/front_ram_sp_case.sv
dv/unit/front/front_ram_1r1w_case.sv
dv/unit/front/front_pipeline_case.sv
dv/unit/front/front_reset_sync_case.sv
dv/unit/front/tb_front.sv
