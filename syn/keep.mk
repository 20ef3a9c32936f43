# Units synthesized by module

# Map each kept module once per parameter set, after syn/dedup.tcl has joined the modules
# that slang creates per instance. The flat mappings of lgm_inv4 and of lgm_gram at 8 chains
# were stopped after 50 minutes or more in ABC. Clear a unit's list on the command line to
# run it flat.
LGM_KEEP_lgm_inv4 = lgm_inv_cond lgm_inv2 lgm_inv2_det lgm_recip lgm_inv_kg lgm_inv_kg_entry \
                    lgm_inv_hp lgm_inv_hp_part lgm_inv_sub lgm_inv_cancel lgm_inv_scale \
                    lgm_inv_scale_entry lgm_inv_norm lgm_inv_delay lgm_inv_delay_ram lgm_cmul

# Keep the per-chain units flat at their 2-chain timing size, where constants remove the
# masked chains, and map them by module at 8 chains
ifneq ($(findstring NUM_CHAINS 8,$(LGM_PARAMS_lgm_gram)),)
LGM_KEEP_lgm_gram = lgm_cmul lgm_gram_split_sum lgm_add_tree lgm_normalize lgm_sign_count
endif
ifneq ($(findstring NUM_CHAINS 8,$(LGM_PARAMS_lgm_wgen)),)
LGM_KEEP_lgm_wgen = lgm_wgen_stream lgm_wgen_weights lgm_wgen_lane lgm_recip
endif
ifneq ($(findstring NUM_CHAINS 8,$(LGM_PARAMS_lgm_track)),)
LGM_KEEP_lgm_track = lgm_cmul lgm_add_tree lgm_track_verdict lgm_recip
endif
ifneq ($(findstring NUM_CHAINS 8,$(LGM_PARAMS_lgm_eq)),)
LGM_KEEP_lgm_eq = lgm_eq_chain lgm_eq_stream lgm_cmul lgm_add_tree
endif
