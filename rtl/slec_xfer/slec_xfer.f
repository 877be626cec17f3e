rtl/slec_xfer/slec_xfer_bank.v
rtl/slec_xfer/slec_xfer_log.v
rtl/slec_xfer/slec_xfer_db.v
rtl/slec_xfer/slec_xfer_out.v
rtl/slec_xfer/slec_xfer.v
