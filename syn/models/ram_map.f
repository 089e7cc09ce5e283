+define+CQF_MACROS
rtl/common/cqf_ram_sp.v
rtl/common/cqf_ram_1r1w.v
syn/models/fakeram7_256x256.v
syn/models/fakeram7_64x256.v
syn/models/fakeram7_2048x39.v
syn/models/fakeregfile_128x64.v
syn/models/fakeregfile_64x64.v
syn/models/cqf_ram_sp_check.sv
syn/models/cqf_ram_1r1w_check.sv
syn/models/cqf_ram_map_tb.sv
