// receive filter, inbound queues, completion delivery and onx_fc with flat ports for cocotb
module onx_ord_ib_tb
  import onx_pkg::*;
  import onx_ord_pkg::*;
#(
    parameter int unsigned CNT_W = 12,
    parameter int unsigned WAIT_DEPTH = 256,
    parameter int unsigned NP_PASS = 64,
    parameter int unsigned UPDATE_PERIOD = 1024
) (
    input  logic         aclk,
    input  logic         aresetn,
    input  logic         link_clk,
    input  logic         link_rst_n,
    // link
    input  logic [  2:0] mps,
    input  logic         contain,
    input  logic         h_contain,
    output logic         h_discard,
    input  logic [  1:0] dl_state,
    input  logic         dl_rx_valid,
    input  logic         dl_rx_sop,
    input  logic         dl_rx_eop,
    input  logic [  2:0] dl_rx_last_dws,
    input  logic [127:0] dl_rx_data,
    input  logic         dl_rx_drop,
    input  logic         fc_dllp_valid,
    input  logic [  1:0] fc_dllp_cls,
    input  logic         fc_dllp_init2,
    input  logic [  7:0] fc_dllp_hdr,
    input  logic [ 11:0] fc_dllp_data,
    output logic         fc_tx_valid,
    input  logic         fc_tx_ready,
    output logic [ 31:0] fc_tx_dllp,
    output logic         fc_init_done,
    output logic [  7:0] rx_p_hdr_avail,
    output logic [ 11:0] rx_p_data_avail,
    output logic [  7:0] rx_np_hdr_avail,
    output logic         msg_valid,
    output logic [127:0] msg_hdr,
    output logic         err_valid,
    output logic [  4:0] err_code,
    output logic [127:0] err_hdr,
    output logic         fc_err_valid,
    output logic         l_restart,
    // host
    output logic         h_restart,
    output logic         ib_p_valid,
    input  logic         ib_p_ready,
    output logic [127:0] ib_p_hdr,
    output logic         ib_p_sop,
    output logic         ib_p_eop,
    output logic [  3:0] ib_p_dws,
    output logic [255:0] ib_p_data,
    output logic         ib_p_abort,
    input  logic         ib_p_retire,
    output logic         ib_np_valid,
    input  logic         ib_np_ready,
    output logic [127:0] ib_np_hdr,
    output logic         ib_np_ur,
    output logic         ib_np_clear,
    output logic         ib_np_seen,
    output logic         ib_cpl_valid,
    input  logic         ib_cpl_ready,
    output logic         ib_cpl_sop,
    output logic         ib_cpl_eop,
    output logic [  3:0] ib_cpl_dws,
    output logic [255:0] ib_cpl_data,
    output logic [127:0] ib_cpl_hdr,
    output logic         ib_cpl_clear,
    output logic         ib_cpl_clear_valid,
    output logic [  9:0] ib_cpl_clear_tag,
    output logic         ib_cpl_abort,
    output logic         ib_cpl_drop
);

  // clocks stay low until the testbench sets clocks_on, so that no edge is seen on random initial
  // values before reset is driven
  bit clocks_on = 1'b0;
  wire aclk_gated = aclk & clocks_on;
  wire link_clk_gated = link_clk & clocks_on;

  link_beat_t rx_beat;
  fc_dllp_t dllp;
  err_record_t err, fc_err;
  host_beat_t p_beat, cpl_beat;
  assign rx_beat = '{
          sop: dl_rx_sop,
          eop: dl_rx_eop,
          last_dws: dl_rx_last_dws,
          data: dl_rx_data
      };
  assign dllp = '{
          update: 1'b0,
          cls: credit_class_e'(fc_dllp_cls),
          init2: fc_dllp_init2,
          hdr_fc: fc_dllp_hdr,
          data_fc: fc_dllp_data
      };

  // receive filter to queues and credits
  logic consume_valid, refund_valid, free_valid;
  credit_class_e consume_cls, refund_cls, free_cls;
  logic [FC_DATA_W-1:0] consume_data, refund_data, free_data;
  logic q_p_ready, q_np_ready;
  logic [ $clog2(IB_CPL_HDRS+1)-1:0] q_cpl_hdrs_free;
  logic [$clog2(IB_CPL_WORDS+1)-1:0] q_cpl_words_free;
  logic q_p_word_valid, q_p_commit, q_p_abort, q_np_commit, q_np_ur;
  logic q_cpl_word_valid, q_cpl_last, q_cpl_commit, q_cpl_abort;
  logic [HOST_DATA_W-1:0] q_p_word, q_cpl_word;
  tlp_hdr_t q_p_hdr, q_np_hdr, q_cpl_hdr;
  logic [LEN_W-1:0] q_cpl_len;
  logic ret_p_hdr, ret_np_hdr;
  logic [FC_DATA_W-1:0] ret_p_data;
  logic [7:0] p_hdr_avail, np_hdr_avail;
  logic [11:0] p_data_avail;

  onx_ord_rx_filter u_filter (
      .link_clk_i        (link_clk_gated),
      .link_rst_ni       (link_rst_n),
      .mps_i             (size_code_e'(mps)),
      .contain_i         (contain),
      .dl_rx_valid_i     (dl_rx_valid),
      .dl_rx_beat_i      (rx_beat),
      .dl_rx_drop_i      (dl_rx_drop),
      .rx_p_hdr_avail_i  (p_hdr_avail),
      .rx_p_data_avail_i (p_data_avail),
      .rx_np_hdr_avail_i (np_hdr_avail),
      .rx_consume_valid_o(consume_valid),
      .rx_consume_cls_o  (consume_cls),
      .rx_consume_data_o (consume_data),
      .rx_refund_valid_o (refund_valid),
      .rx_refund_cls_o   (refund_cls),
      .rx_refund_data_o  (refund_data),
      .rx_free_valid_o   (free_valid),
      .rx_free_cls_o     (free_cls),
      .rx_free_data_o    (free_data),
      .q_restart_i       (l_restart),
      .q_p_ready_i       (q_p_ready),
      .q_np_ready_i      (q_np_ready),
      .q_cpl_hdrs_free_i (q_cpl_hdrs_free),
      .q_cpl_words_free_i(q_cpl_words_free),
      .q_p_word_valid_o  (q_p_word_valid),
      .q_p_word_o        (q_p_word),
      .q_p_commit_o      (q_p_commit),
      .q_p_hdr_o         (q_p_hdr),
      .q_p_abort_o       (q_p_abort),
      .q_np_commit_o     (q_np_commit),
      .q_np_hdr_o        (q_np_hdr),
      .q_np_ur_o         (q_np_ur),
      .q_cpl_word_valid_o(q_cpl_word_valid),
      .q_cpl_word_o      (q_cpl_word),
      .q_cpl_last_o      (q_cpl_last),
      .q_cpl_commit_o    (q_cpl_commit),
      .q_cpl_hdr_o       (q_cpl_hdr),
      .q_cpl_len_o       (q_cpl_len),
      .q_cpl_abort_o     (q_cpl_abort),
      .msg_valid_o       (msg_valid),
      .msg_hdr_o         (msg_hdr),
      .err_valid_o       (err_valid),
      .err_o             (err)
  );

  // inbound queues
  logic h_cpl_valid, h_cpl_ready, h_cpl_data_valid, h_cpl_data_ready;
  ib_cpl_t h_cpl;
  logic [HOST_DATA_W-1:0] h_cpl_data;
  logic [3:0] h_cpl_clear_inc;

  onx_ord_ib_queue #(
      .CNT_W  (CNT_W),
      .NP_PASS(NP_PASS)
  ) u_queue (
      .link_clk_i        (link_clk_gated),
      .link_rst_ni       (link_rst_n),
      .test_mode_i       (1'b0),
      .l_restart_o       (l_restart),
      .l_p_ready_o       (q_p_ready),
      .l_np_ready_o      (q_np_ready),
      .l_cpl_hdrs_free_o (q_cpl_hdrs_free),
      .l_cpl_words_free_o(q_cpl_words_free),
      .l_p_word_valid_i  (q_p_word_valid),
      .l_p_word_i        (q_p_word),
      .l_p_commit_i      (q_p_commit),
      .l_p_hdr_i         (q_p_hdr),
      .l_p_abort_i       (q_p_abort),
      .l_np_commit_i     (q_np_commit),
      .l_np_hdr_i        (q_np_hdr),
      .l_np_ur_i         (q_np_ur),
      .l_cpl_word_valid_i(q_cpl_word_valid),
      .l_cpl_word_i      (q_cpl_word),
      .l_cpl_last_i      (q_cpl_last),
      .l_cpl_commit_i    (q_cpl_commit),
      .l_cpl_hdr_i       (q_cpl_hdr),
      .l_cpl_len_i       (q_cpl_len),
      .l_cpl_abort_i     (q_cpl_abort),
      .ret_p_hdr_o       (ret_p_hdr),
      .ret_p_data_o      (ret_p_data),
      .ret_np_hdr_o      (ret_np_hdr),
      .l_contain_i       (contain),
      .l_dl_up_i         (dl_state_e'(dl_state) != DL_INACTIVE),
      .aclk_i            (aclk_gated),
      .aresetn_i         (aresetn),
      .h_restart_o       (h_restart),
      .h_contain_i       (h_contain),
      .h_discard_o       (h_discard),
      .ib_p_valid_o      (ib_p_valid),
      .ib_p_ready_i      (ib_p_ready),
      .ib_p_hdr_o        (ib_p_hdr),
      .ib_p_beat_o       (p_beat),
      .ib_p_abort_o      (ib_p_abort),
      .ib_p_retire_i     (ib_p_retire),
      .ib_np_valid_o     (ib_np_valid),
      .ib_np_ready_i     (ib_np_ready),
      .ib_np_hdr_o       (ib_np_hdr),
      .ib_np_ur_o        (ib_np_ur),
      .ib_np_clear_o     (ib_np_clear),
      .ib_np_seen_o      (ib_np_seen),
      .h_cpl_valid_o     (h_cpl_valid),
      .h_cpl_ready_i     (h_cpl_ready),
      .h_cpl_o           (h_cpl),
      .h_cpl_data_valid_o(h_cpl_data_valid),
      .h_cpl_data_ready_i(h_cpl_data_ready),
      .h_cpl_data_o      (h_cpl_data),
      .h_cpl_clear_inc_o (h_cpl_clear_inc),
      .h_idle_o          ()
  );

  onx_ord_cpl_deliver #(
      .CNT_W     (CNT_W),
      .WAIT_DEPTH(WAIT_DEPTH)
  ) u_deliver (
      .aclk_i              (aclk_gated),
      .aresetn_i           (aresetn),
      .test_mode_i         (1'b0),
      .restart_i           (h_restart),
      .contain_i           (1'b0),
      .h_cpl_valid_i       (h_cpl_valid),
      .h_cpl_ready_o       (h_cpl_ready),
      .h_cpl_i             (h_cpl),
      .h_cpl_data_valid_i  (h_cpl_data_valid),
      .h_cpl_data_ready_o  (h_cpl_data_ready),
      .h_cpl_data_i        (h_cpl_data),
      .clear_inc_i         (h_cpl_clear_inc),
      .ib_cpl_valid_o      (ib_cpl_valid),
      .ib_cpl_ready_i      (ib_cpl_ready),
      .ib_cpl_o            (cpl_beat),
      .ib_cpl_hdr_o        (ib_cpl_hdr),
      .ib_cpl_clear_o      (ib_cpl_clear),
      .ib_cpl_clear_valid_o(ib_cpl_clear_valid),
      .ib_cpl_clear_tag_o  (ib_cpl_clear_tag),
      .ib_cpl_abort_o      (ib_cpl_abort),
      .ib_cpl_drop_o       (ib_cpl_drop),
      .idle_o              ()
  );

  // flow control, receive side
  logic [2:0][ FC_HDR_W-1:0] tx_hdr_unused;
  logic [2:0][FC_DATA_W-1:0] tx_data_unused;

  onx_fc #(
      .UPDATE_PERIOD(UPDATE_PERIOD),
      .INIT_PERIOD  (16)
  ) u_fc (
      .link_clk_i        (link_clk_gated),
      .link_rst_ni       (link_rst_n),
      .dl_state_i        (dl_state_e'(dl_state)),
      .fc_init_done_o    (fc_init_done),
      .pm_flush_i        (1'b0),
      .update_owed_o     (),
      .fc_dllp_valid_i   (fc_dllp_valid),
      .fc_dllp_i         (dllp),
      .rx_tlp_i          (dl_rx_valid && dl_rx_sop),
      .fc_tx_req_valid_o (fc_tx_valid),
      .fc_tx_req_ready_i (fc_tx_ready),
      .fc_tx_req_o       (fc_tx_dllp),
      .rx_consume_valid_i(consume_valid),
      .rx_consume_cls_i  (consume_cls),
      .rx_consume_data_i (consume_data),
      .rx_refund_valid_i (refund_valid),
      .rx_refund_cls_i   (refund_cls),
      .rx_refund_data_i  (refund_data),
      .rx_free_valid_i   (free_valid),
      .rx_free_cls_i     (free_cls),
      .rx_free_data_i    (free_data),
      .ret_p_hdr_i       (ret_p_hdr),
      .ret_p_data_i      (ret_p_data),
      .ret_np_hdr_i      (ret_np_hdr),
      .rx_flush_i        (l_restart),
      .rx_p_hdr_avail_o  (p_hdr_avail),
      .rx_p_data_avail_o (p_data_avail),
      .rx_np_hdr_avail_o (np_hdr_avail),
      .tx_hdr_avail_o    (tx_hdr_unused),
      .tx_data_avail_o   (tx_data_unused),
      .tx_commit_valid_i (1'b0),
      .tx_commit_cls_i   (CLASS_P),
      .tx_commit_data_i  ('0),
      .tx_nullify_valid_i(1'b0),
      .tx_nullify_hdr_i  ('0),
      .err_valid_o       (fc_err_valid),
      .err_o             (fc_err)
  );

  assign rx_p_hdr_avail = p_hdr_avail;
  assign rx_p_data_avail = p_data_avail;
  assign rx_np_hdr_avail = np_hdr_avail;
  assign err_code = err.code;
  assign err_hdr = err.hdr;
  assign ib_p_sop = p_beat.sop;
  assign ib_p_eop = p_beat.eop;
  assign ib_p_dws = p_beat.dws;
  assign ib_p_data = p_beat.data;
  assign ib_cpl_sop = cpl_beat.sop;
  assign ib_cpl_eop = cpl_beat.eop;
  assign ib_cpl_dws = cpl_beat.dws;
  assign ib_cpl_data = cpl_beat.data;

endmodule
