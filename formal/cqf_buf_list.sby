[tasks]
items8
items6
items4
items4_cover

[options]
timeout 1800
items8: mode prove
items8: depth 3
items6: mode prove
items6: depth 3
items4: mode prove
items4: depth 3
items4_cover: mode cover
items4_cover: depth 20

[engines]
items8: smtbmc bitwuzla
items6: smtbmc yices
items4: smtbmc yices
items4_cover: smtbmc yices

[script]
items8: read_slang -I rtl/include --top cqf_buf_list_formal -G ITEMS=8 -G IDX_W=3 -G CNT_W=5 rtl/common/cqf_ram_1r1w.v rtl/buf/cqf_buf_list.v formal/cqf_buf_list_formal.sv
items6: read_slang -I rtl/include --top cqf_buf_list_formal -G ITEMS=6 -G IDX_W=3 -G CNT_W=4 rtl/common/cqf_ram_1r1w.v rtl/buf/cqf_buf_list.v formal/cqf_buf_list_formal.sv
items4: read_slang -I rtl/include --top cqf_buf_list_formal -G ITEMS=4 -G IDX_W=2 -G CNT_W=4 rtl/common/cqf_ram_1r1w.v rtl/buf/cqf_buf_list.v formal/cqf_buf_list_formal.sv
items4_cover: read_slang -I rtl/include --top cqf_buf_list_formal -G ITEMS=4 -G IDX_W=2 -G CNT_W=4 rtl/common/cqf_ram_1r1w.v rtl/buf/cqf_buf_list.v formal/cqf_buf_list_formal.sv
prep -top cqf_buf_list_formal
memory_map
opt -fast

[files]
rtl/common/cqf_ram_1r1w.v rtl/common/cqf_ram_1r1w.v
rtl/buf/cqf_buf_list.v rtl/buf/cqf_buf_list.v
formal/cqf_buf_list_formal.sv formal/cqf_buf_list_formal.sv
