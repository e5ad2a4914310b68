// RAM wrapper with its ASAP7 macro branch and the macro's simulation model
+define+PSC_ASAP7_MACROS
../../rtl/psc_ram_sp.sv
../tb/fakeram7_2048x39.sv
