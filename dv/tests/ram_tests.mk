# RAM wrapper unit tests

# Macro branch against the model branch, with the macro's simulation model
TESTS += ram_sp_macro
ram_sp_macro_TOP := tb_ram_sp
ram_sp_macro_FILES := dv/tests/ram_sp_macro.f dv/tb/tb_ram_sp.sv
ram_sp_macro_SEEDS := 1 2
