[options]
mode prove
depth 1

[engines]
abc pdr

[script]
read_slang sbk_ecc_pkg.sv sbk_secded64_enc.sv sbk_secded64_dec.sv sbk_secded_tag_enc.sv sbk_secded_tag_dec.sv secded_formal.sv --top secded_formal
prep -top secded_formal

[files]
rtl/common/sbk_ecc_pkg.sv
rtl/common/sbk_secded64_enc.sv
rtl/common/sbk_secded64_dec.sv
rtl/common/sbk_secded_tag_enc.sv
rtl/common/sbk_secded_tag_dec.sv
dv/unit/common/formal/secded_formal.sv
