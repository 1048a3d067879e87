+incdir+rtl/include
rtl/erx_adccal.v
rtl/erx_apb_slave.v
rtl/erx_adccal_csr.v
rtl/erx_adccal_est.v
rtl/erx_adccal_loop.v
rtl/erx_adccal_ram.v
rtl/erx_adccal_step.v
rtl/erx_adccal_trim.v
rtl/erx_irq_reg.v
rtl/erx_popcount.v
rtl/erx_rst_sync.v
