rtl/slec_nlp/slec_nlp_lfsr.v
rtl/slec_nlp/slec_nlp_rule.v
rtl/slec_nlp/slec_nlp_out.v
rtl/slec_nlp/slec_nlp_stat.v
rtl/slec_nlp/slec_nlp.v
