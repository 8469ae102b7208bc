+incdir+rtl
rtl/macros/fakeram7_128x64.v
rtl/macros/fakeram7_2048x39.v
rtl/macros/fakeram7_256x256.v
rtl/macros/fakeram7_256x32.v
rtl/macros/fakeram7_256x34.v
rtl/macros/fakeram7_64x21.v
rtl/macros/fakeram7_64x25.v
rtl/macros/fakeram7_64x256.v
rtl/macros/fakeram7_64x28.v
rtl/macros/fakeram_256x128.v
rtl/macros/fakeram_256x64.v
rtl/macros/fakeram_32x46.v
rtl/macros/fakeram_512x8.v
rtl/macros/fakeram_64x20.v
rtl/macros/fakeram_64x22.v
rtl/brq_ram_macro.v
rtl/brq_ram_sp.v
rtl/brq_ncacc.v
rtl/brq_ncacc_banks.v
rtl/brq_ncacc_power.v
rtl/brq_ncacc_rows.v
