[tasks]
word0 full w0
word1 full w1
word2 full w2
word3 full w3
word4 full w4
word5 full w5
word6 full w6
word7 full w7
short1 short w1
short2 short w2
short3 short w3
short4 short w4
short5 short w5
short6 short w6
short7 short w7
codec

[options]
full: mode bmc
full: depth 9
short: mode bmc
short: depth 7
codec: mode prove

[engines]
full: smtbmc bitwuzla
short: smtbmc bitwuzla
codec: abc pdr

[script]
w0: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=0 --top data_formal
w1: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=1 --top data_formal
w2: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=2 --top data_formal
w3: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=3 --top data_formal
w4: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=4 --top data_formal
w5: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=5 --top data_formal
w6: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=6 --top data_formal
w7: read_slang -F rtl/sbk_llc.f -v rtl/macros/sbk_macro_1p_model.sv -v rtl/macros/sbk_macro_2p_model.sv -v rtl/macros/RM_IHPSG13_2P_64x32_c2.sv -v rtl/macros/RM_IHPSG13_1P_64x64_c2_bm_bist.sv data_formal.sv -G WORD=7 --top data_formal
codec: read_slang -F rtl/sbk_llc.f codec_formal.sv --top codec_formal
full: prep -top data_formal
short: prep -top data_formal
codec: prep -top codec_formal
# The decoders are cut, so that the assumption on the tracked word's decode is all the proof
# knows of them. Each word is encoded and written under its own mask, so the encoders of the
# other words are cut too. Each cut first checks that it names every signal it should.
full: select -assert-count 24 w:u_data.g_decode*.u_dec.data_corrected w:u_data.g_decode*.u_dec.single_error w:u_data.g_decode*.u_dec.double_error
full: cutpoint w:u_data.g_decode*.u_dec.data_corrected w:u_data.g_decode*.u_dec.single_error w:u_data.g_decode*.u_dec.double_error
short: select -assert-count 24 w:u_data.g_decode*.u_dec.data_corrected w:u_data.g_decode*.u_dec.single_error w:u_data.g_decode*.u_dec.double_error
short: cutpoint w:u_data.g_decode*.u_dec.data_corrected w:u_data.g_decode*.u_dec.single_error w:u_data.g_decode*.u_dec.double_error
w0: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?0?.u_enc.check %d
w0: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?0?.u_enc.check %d
w1: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?1?.u_enc.check %d
w1: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?1?.u_enc.check %d
w2: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?2?.u_enc.check %d
w2: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?2?.u_enc.check %d
w3: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?3?.u_enc.check %d
w3: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?3?.u_enc.check %d
w4: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?4?.u_enc.check %d
w4: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?4?.u_enc.check %d
w5: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?5?.u_enc.check %d
w5: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?5?.u_enc.check %d
w6: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?6?.u_enc.check %d
w6: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?6?.u_enc.check %d
w7: select -assert-count 7 w:u_data.g_encode*.u_enc.check w:u_data.g_encode?7?.u_enc.check %d
w7: cutpoint w:u_data.g_encode*.u_enc.check w:u_data.g_encode?7?.u_enc.check %d

[files]
rtl rtl
data_formal.sv dv/formal/data_formal.sv
codec_formal.sv dv/formal/codec_formal.sv
