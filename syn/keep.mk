# Units synthesized by module

# slang gives every instance its own module, so syn/dedup.tcl first joins the instances of
# each parameter set, and ABC then maps each kept module once. A unit with a keep list here
# is synthesized by module, and setting its list empty on the command line runs it flat.
# The flat mappings of lgm_inv4 and of lgm_gram at 8 chains ran for hours.
LGM_KEEP_lgm_inv4 = lgm_inv_cond lgm_inv2 lgm_recip lgm_inv_kg lgm_inv_hp lgm_inv_sub \
                    lgm_inv_scale lgm_inv_norm lgm_inv_delay lgm_inv_delay_ram lgm_cmul
LGM_KEEP_lgm_gram = lgm_cmul lgm_gram_split_sum lgm_add_tree lgm_normalize lgm_sign_count
