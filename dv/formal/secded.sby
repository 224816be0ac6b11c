[tasks]
item
pair

[options]
mode prove

[engines]
abc pdr

[script]
item: read_slang --top ashl_secded_formal -G DATA_W=32 ashl_pkg.sv ashl_secded_enc.sv ashl_secded_dec.sv ashl_secded_formal.sv
pair: read_slang --top ashl_secded_formal -G DATA_W=46 ashl_pkg.sv ashl_secded_enc.sv ashl_secded_dec.sv ashl_secded_formal.sv
prep -top ashl_secded_formal

[files]
rtl/common/ashl_pkg.sv
rtl/common/ashl_secded_enc.sv
rtl/common/ashl_secded_dec.sv
dv/formal/ashl_secded_formal.sv
