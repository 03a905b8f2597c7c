foreach unit {
  onx_axi_slv onx_axi_mst onx_cpl onx_msg onx_regs onx_port onx_tag onx_err onx_pm
  onx_dll_tx onx_dll_rx onx_fc onx_ord_ob_queue onx_ord_ob_arb onx_ord_ib_queue onx_ord_ib_dispatch
  onx_ord_cpl_deliver onx_ord_rx_filter
} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
