rtl/slec_tone/slec_tone_ref.v
rtl/slec_tone/slec_tone_corr.v
rtl/slec_tone/slec_tone_stream.v
rtl/slec_tone/slec_tone_fifo.v
rtl/slec_tone/slec_tone_core.v
rtl/slec_tone/slec_tone.v
