// flat-port harness around onx_fc for cocotb
module onx_fc_tb
  import onx_pkg::*;
#(
    parameter int unsigned UPDATE_PERIOD = 2048,
    parameter int unsigned INIT_PERIOD   = 16
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [ 1:0] dl_state,
    output logic        fc_init_done,
    input  logic        fc_dllp_valid,
    input  logic [ 1:0] fc_dllp_cls,
    input  logic        fc_dllp_init2,
    input  logic        fc_dllp_update,
    input  logic [ 7:0] fc_dllp_hdr,
    input  logic [11:0] fc_dllp_data,
    input  logic        rx_tlp,
    output logic        fc_tx_valid,
    input  logic        fc_tx_ready,
    output logic [31:0] fc_tx_dllp,
    input  logic        consume_valid,
    input  logic [ 1:0] consume_cls,
    input  logic [11:0] consume_data,
    input  logic        refund_valid,
    input  logic [ 1:0] refund_cls,
    input  logic [11:0] refund_data,
    input  logic        free_valid,
    input  logic [ 1:0] free_cls,
    input  logic [11:0] free_data,
    input  logic        ret_p_hdr,
    input  logic [11:0] ret_p_data,
    input  logic        ret_np_hdr,
    input  logic        rx_flush,
    input  logic        pm_flush,
    output logic        update_owed,
    output logic [ 7:0] rx_p_hdr_avail,
    output logic [11:0] rx_p_data_avail,
    output logic [ 7:0] rx_np_hdr_avail,
    output logic [23:0] tx_hdr_avail,
    output logic [35:0] tx_data_avail,
    input  logic        commit_valid,
    input  logic [ 1:0] commit_cls,
    input  logic [11:0] commit_data,
    input  logic        nullify_valid,
    input  logic [31:0] nullify_hdr,
    output logic        err_valid,
    output logic [ 4:0] err_code,
    output logic [31:0] err_dllp
);

  // clocks stay low until the testbench sets clocks_on, so that no edge is seen on random initial
  // values before reset is driven
  bit clocks_on = 1'b0;
  wire clk_gated = clk & clocks_on;

  fc_dllp_t dllp;
  err_record_t err;
  logic [2:0][FC_HDR_W-1:0] hdr_avail;
  logic [2:0][FC_DATA_W-1:0] data_avail;

  assign dllp.update = fc_dllp_update;
  assign dllp.cls = credit_class_e'(fc_dllp_cls);
  assign dllp.init2 = fc_dllp_init2;
  assign dllp.hdr_fc = fc_dllp_hdr;
  assign dllp.data_fc = fc_dllp_data;

  onx_fc #(
      .UPDATE_PERIOD(UPDATE_PERIOD),
      .INIT_PERIOD  (INIT_PERIOD)
  ) u_dut (
      .link_clk_i        (clk_gated),
      .link_rst_ni       (rst_n),
      .dl_state_i        (dl_state_e'(dl_state)),
      .fc_init_done_o    (fc_init_done),
      .fc_dllp_valid_i   (fc_dllp_valid),
      .fc_dllp_i         (dllp),
      .rx_tlp_i          (rx_tlp),
      .fc_tx_req_valid_o (fc_tx_valid),
      .fc_tx_req_ready_i (fc_tx_ready),
      .fc_tx_req_o       (fc_tx_dllp),
      .rx_consume_valid_i(consume_valid),
      .rx_consume_cls_i  (credit_class_e'(consume_cls)),
      .rx_consume_data_i (consume_data),
      .rx_refund_valid_i (refund_valid),
      .rx_refund_cls_i   (credit_class_e'(refund_cls)),
      .rx_refund_data_i  (refund_data),
      .rx_free_valid_i   (free_valid),
      .rx_free_cls_i     (credit_class_e'(free_cls)),
      .rx_free_data_i    (free_data),
      .ret_p_hdr_i       (ret_p_hdr),
      .ret_p_data_i      (ret_p_data),
      .ret_np_hdr_i      (ret_np_hdr),
      .rx_flush_i        (rx_flush),
      .pm_flush_i        (pm_flush),
      .update_owed_o     (update_owed),
      .rx_p_hdr_avail_o  (rx_p_hdr_avail),
      .rx_p_data_avail_o (rx_p_data_avail),
      .rx_np_hdr_avail_o (rx_np_hdr_avail),
      .tx_hdr_avail_o    (hdr_avail),
      .tx_data_avail_o   (data_avail),
      .tx_commit_valid_i (commit_valid),
      .tx_commit_cls_i   (credit_class_e'(commit_cls)),
      .tx_commit_data_i  (commit_data),
      .tx_nullify_valid_i(nullify_valid),
      .tx_nullify_hdr_i  (tlp_dw0_t'(nullify_hdr)),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  assign tx_hdr_avail = hdr_avail;
  assign tx_data_avail = data_avail;
  assign err_code = err.code;
  assign err_dllp = err.hdr[0];

endmodule
