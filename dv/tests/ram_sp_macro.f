// RAM wrapper with its ASAP7 macro branches, the macros' simulation models and a lint top
+define+PSC_ASAP7_MACROS
../../rtl/psc_ram_sp.sv
../tb/psc_tb_sram_model.sv
../tb/fakeram7_2048x39.sv
../tb/fakeram7_256x32.sv
../tb/fakeram7_128x64.sv
../tb/psc_ram_sp_macro_top.sv
