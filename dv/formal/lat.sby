[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top ashl_lat_formal ashl_pkg.sv ashl_csr_if.sv ashl_seq_if.sv ashl_dec_if.sv ashl_release_if.sv ashl_lat_fifo.sv ashl_lat.sv ashl_lat_formal.sv
prep -top ashl_lat_formal
flatten
memory_map
opt -fast

[files]
rtl/common/ashl_pkg.sv
rtl/common/ashl_csr_if.sv
rtl/common/ashl_seq_if.sv
rtl/common/ashl_dec_if.sv
rtl/common/ashl_release_if.sv
rtl/lat/ashl_lat_fifo.sv
rtl/lat/ashl_lat.sv
dv/formal/ashl_lat_formal.sv
