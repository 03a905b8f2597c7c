onx_ord_pkg.sv
onx_ord_ob_queue.sv
onx_ord_ob_seg.sv
onx_ord_ob_order.sv
onx_ord_ob_fmt.sv
onx_ord_ob_stall.sv
onx_ord_ob_arb.sv
onx_ord_rx_decode.sv
onx_ord_rx_filter.sv
onx_ord_ib_link.sv
onx_ord_ib_host.sv
onx_ord_ib_discard.sv
onx_ord_ib_queue.sv
onx_ord_cpl_deliver.sv
