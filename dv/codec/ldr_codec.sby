[tasks]
random
erasure

[options]
mode prove
depth 5

[engines]
smtbmc bitwuzla

[script]
random: read_slang -DFORMAL -DCODEC_RANDOM --top ldr_codec_formal ldr_pkg.sv ldr_time_if.sv ldr_dec_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_dec.sv ldr_codec_chk.sv ldr_codec_formal.sv
erasure: read_slang -DFORMAL -DCODEC_ERASURE --top ldr_codec_formal ldr_pkg.sv ldr_time_if.sv ldr_dec_if.sv ldr_res_if.sv ldr_gf_pkg.sv ldr_enc.sv ldr_dec.sv ldr_codec_chk.sv ldr_codec_formal.sv
prep -top ldr_codec_formal

[files]
rtl/ldr_pkg.sv
rtl/ldr_time_if.sv
rtl/ldr_dec_if.sv
rtl/ldr_res_if.sv
rtl/ldr_gf_pkg.sv
rtl/ldr_enc.sv
rtl/ldr_dec.sv
rtl/chk/ldr_codec_chk.sv
dv/codec/ldr_codec_formal.sv
