// Simulation models of the platform macros; synthesis reads the macros as black boxes
rtl/macros/kp_model_ram_sp.v
rtl/macros/kp_model_regfile.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeregfile_128x64.v
rtl/macros/fakeregfile_64x64.v
