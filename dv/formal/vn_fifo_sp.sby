[tasks]
prove4
prove6
cover

[options]
prove4: mode prove
prove6: mode prove
cover: mode cover
cover: depth 40

[engines]
prove4: abc pdr
prove6: abc pdr
cover: smtbmc yices

[script]
prove4: read_slang -DFORMAL -I. vn_ram_pkg.sv vn_fifo_sp.sv vn_ram_1rw.sv vn_formal_start.sv vn_fifo_sp_formal.sv --top vn_fifo_sp_formal -G DEPTH=4 -G WIDTH=1 -G TALLY_W=4
prove6: read_slang -DFORMAL -I. vn_ram_pkg.sv vn_fifo_sp.sv vn_ram_1rw.sv vn_formal_start.sv vn_fifo_sp_formal.sv --top vn_fifo_sp_formal -G DEPTH=6 -G WIDTH=1 -G TALLY_W=4
cover: read_slang -DFORMAL -I. vn_ram_pkg.sv vn_fifo_sp.sv vn_ram_1rw.sv vn_formal_start.sv vn_fifo_sp_formal.sv --top vn_fifo_sp_formal -G DEPTH=8 -G WIDTH=2 -G TALLY_W=5
prep -top vn_fifo_sp_formal

[files]
rtl/include/vn_assert.svh
rtl/common/vn_ram_pkg.sv
rtl/common/vn_fifo_sp.sv
rtl/common/vn_ram_1rw.sv
dv/formal/vn_formal_start.sv
dv/formal/vn_fifo_sp_formal.sv
