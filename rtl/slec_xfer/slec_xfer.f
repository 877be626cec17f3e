rtl/slec_xfer/slec_xfer.v
