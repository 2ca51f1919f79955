+incdir+rtl/pkg
rtl/lib/mo_ram_sp.sv
rtl/macros/fakeram_256x128.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_256x34.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram_256x64.sv
dv/unit/ram_sp/tb.sv
