# M25: the two extra address bits only reach bits of the difference above OFFSET_W, which the assignment drops, so onx_tag_alloc is unchanged
[gold]
read_slang -DONX_NO_ASSERT -I rtl/lib rtl/onx_pkg.sv rtl/lib/onx_ram_1r1w.sv rtl/lib/onx_fifo.sv rtl/tag/onx_tag_pkg.sv rtl/tag/onx_tag_alloc.sv --top onx_tag_alloc
prep -top onx_tag_alloc

[gate]
read_slang -DONX_NO_ASSERT -I rtl/lib rtl/onx_pkg.sv rtl/lib/onx_ram_1r1w.sv rtl/lib/onx_fifo.sv rtl/tag/onx_tag_pkg.sv build/mutants_eq/M25/rtl/tag/onx_tag_alloc.sv --top onx_tag_alloc
prep -top onx_tag_alloc

[strategy sat]
use sat
depth 5
