dv/macros/rqc_sram_macro_model.sv
dv/macros/fakeram_256x128.sv
dv/macros/fakeram7_256x256.sv
dv/macros/fakeram7_256x32.sv
dv/macros/fakeram7_2048x39.sv
dv/macros/ICGx1_ASAP7_75t_R.sv
