# Directed tests from the counterexample traces of the protocol models. This fragment sorts before
# tb.mk, which expands TB_TESTS; the tests run in the harness builds.
TB_TESTS += \
  top_model_cex_1:default:201 \
  top_model_cex_2:default:202 \
  top_model_cex_3:default:203 \
  top_model_cex_4:default:204 \
  top_model_cex_5:default:205 \
  top_model_cex_6:default:206 \
  top_model_cex_7:default:207 \
  top_model_cex_8:default:208 \
  top_model_cex_9:default:209 \
  top_model_cex_10:default:210 \
  top_model_cex_11:default:211 \
  top_model_cex_12:default:212 \
  top_model_cex_13:default:213 \
  top_model_cex_14:default:214 \
  top_model_cex_15:default:215 \
  top_model_cex_16:default:216 \
  top_model_cex_17:default:217 \
  top_model_cex_18:default:218 \
  top_model_cex_19:default:219 \
  top_model_cex_20:default:220 \
  top_model_cex_21:default:221 \
  top_model_cex_22:default:222 \
  top_model_cex_14_m4:m4:223:top_model_cex_14 \
  top_model_cex_1_min:min:224:top_model_cex_1 \
  top_model_cex_15_min:min:225:top_model_cex_15 \
  top_model_cex_18_min:min:226:top_model_cex_18
