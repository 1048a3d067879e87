+define+ERX_ADCCAL_COSIM
rtl/erx_adccal.v
rtl/erx_adccal_csr.v
rtl/erx_adccal_est.v
rtl/erx_adccal_loop.v
rtl/erx_adccal_ram.v
rtl/erx_adccal_step.v
rtl/erx_adccal_trim.v
