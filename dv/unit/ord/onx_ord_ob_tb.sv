// outbound queues and arbiter with flat ports for cocotb
module onx_ord_ob_tb
  import onx_pkg::*;
#(
    parameter int unsigned STAMP_W = 7,
    parameter int unsigned P_WORDS = OB_P_WORDS,
    parameter int unsigned P_BURSTS = OB_P_BURSTS,
    parameter int unsigned NP_ENTRIES = OB_NP_ENTRIES,
    parameter int unsigned CPL_HDRS = OB_CPL_HDRS,
    parameter int unsigned CPL_WORDS = OB_CPL_WORDS,
    parameter int unsigned TRACK_DEPTH = 8,
    parameter int unsigned STALL_UNIT = STALL_UNIT_LOG2
) (
    input  logic         aclk,
    input  logic         aresetn,
    input  logic         link_clk,
    input  logic         link_rst_n,
    // host
    input  logic         p_data_valid,
    output logic         p_data_ready,
    input  logic [ 31:0] p_data_strb,
    input  logic [255:0] p_data_data,
    input  logic         p_hdr_valid,
    output logic         p_hdr_ready,
    input  logic [ 63:0] p_hdr_addr,
    input  logic [ 12:0] p_hdr_byte_count,
    input  logic [  7:0] p_hdr_words,
    input  logic         p_hdr_ro,
    input  logic         p_hdr_ns,
    output logic [  7:0] p_words_free,
    output logic [  5:0] p_hdrs_free,
    input  logic         np_valid,
    output logic         np_ready,
    input  logic [127:0] np_hdr,
    input  logic [ 31:0] np_data,
    input  logic         cpl_hdr_valid,
    output logic         cpl_hdr_ready,
    input  logic [127:0] cpl_hdr,
    input  logic [ 10:0] cpl_len,
    input  logic         cpl_data_valid,
    output logic         cpl_data_ready,
    input  logic         cpl_data_sop,
    input  logic         cpl_data_eop,
    input  logic [  3:0] cpl_data_dws,
    input  logic [255:0] cpl_data_data,
    input  logic         cpl_flush,
    output logic         ob_restart,
    // link
    input  logic [  2:0] mps,
    input  logic [ 15:0] root_port_id,
    input  logic [ 15:0] stall_limit,
    input  logic [  1:0] dl_state,
    input  logic         tx_block,
    input  logic         contain,
    input  logic [ 23:0] tx_hdr_avail,
    input  logic [ 35:0] tx_data_avail,
    output logic         tx_commit_valid,
    output logic [  1:0] tx_commit_cls,
    output logic [ 11:0] tx_commit_data,
    output logic         tl_tx_valid,
    input  logic         tl_tx_ready,
    output logic         tl_tx_sop,
    output logic         tl_tx_eop,
    output logic [  2:0] tl_tx_last_dws,
    output logic [127:0] tl_tx_data,
    output logic [ 11:0] tl_tx_dws,
    output logic         tl_tx_abort,
    output logic         l_restart,
    output logic         tx_pending,
    output logic         discard,
    output logic         stall
);

  // clocks stay low until the testbench sets clocks_on, so that no edge is seen on random initial
  // values before reset is driven
  bit  clocks_on = 1'b0;
  wire aclk_gated = aclk & clocks_on;
  wire link_clk_gated = link_clk & clocks_on;

  localparam int unsigned HOST_DATA = HOST_DATA_W;

  ob_word_t p_word;
  ob_burst_t p_burst;
  ob_np_t np_entry;
  tlp_desc_t cpl_desc;
  host_beat_t cpl_beat;
  link_beat_t beat;

  assign p_word = '{strb: p_data_strb, data: p_data_data};
  assign p_burst = '{
          addr: p_hdr_addr,
          byte_count: p_hdr_byte_count,
          words: p_hdr_words,
          ro: p_hdr_ro,
          ns: p_hdr_ns
      };
  assign np_entry = '{hdr: np_hdr, data: np_data};
  assign cpl_desc = '{port: '0, cls: CLASS_CPL, len_dw: cpl_len, hdr: cpl_hdr};
  assign cpl_beat = '{
          sop: cpl_data_sop,
          eop: cpl_data_eop,
          dws: cpl_data_dws,
          data: cpl_data_data
      };

  logic burst_valid, burst_ready, strb_valid, strb_ready, strb_last, data_valid, data_ready;
  ob_burst_t burst;
  logic [STAMP_W-1:0] burst_np_stamp, burst_cpl_stamp, np_stamp, cpl_stamp;
  logic [HOST_STRB_W-1:0] strb;
  logic [HOST_DATA-1:0] data, cpl_data;
  logic l_np_valid, l_np_ready, l_cpl_valid, l_cpl_ready, l_cpl_data_valid, l_cpl_data_ready;
  ob_np_t l_np;
  tlp_desc_t l_cpl;
  logic [2:0][FC_HDR_W-1:0] hdr_avail;
  logic [2:0][FC_DATA_W-1:0] data_avail;
  credit_class_e commit_cls;

  // the part of the discard that outlasts the flush, registered and synchronized as the port does
  logic cpl_hold_link_q;
  logic [1:0] cpl_hold_host_q;

  always_ff @(posedge link_clk_gated or negedge link_rst_n) begin
    if (!link_rst_n) begin
      cpl_hold_link_q <= 1'b0;
    end else begin
      cpl_hold_link_q <= discard && !contain;
    end
  end

  always_ff @(posedge aclk_gated or negedge aresetn) begin
    if (!aresetn) begin
      cpl_hold_host_q <= '0;
    end else begin
      cpl_hold_host_q <= {cpl_hold_host_q[0], cpl_hold_link_q};
    end
  end

  onx_ord_ob_queue #(
      .P_WORDS   (P_WORDS),
      .P_BURSTS  (P_BURSTS),
      .NP_ENTRIES(NP_ENTRIES),
      .CPL_HDRS  (CPL_HDRS),
      .CPL_WORDS (CPL_WORDS),
      .STAMP_W   (STAMP_W)
  ) u_queue (
      .aclk_i             (aclk_gated),
      .aresetn_i          (aresetn),
      .test_mode_i        (1'b0),
      .ob_p_data_valid_i  (p_data_valid),
      .ob_p_data_ready_o  (p_data_ready),
      .ob_p_data_i        (p_word),
      .ob_p_hdr_valid_i   (p_hdr_valid),
      .ob_p_hdr_ready_o   (p_hdr_ready),
      .ob_p_hdr_i         (p_burst),
      .ob_p_words_free_o  (p_words_free),
      .ob_p_hdrs_free_o   (p_hdrs_free),
      .ob_np_valid_i      (np_valid),
      .ob_np_ready_o      (np_ready),
      .ob_np_i            (np_entry),
      .ob_cpl_hdr_valid_i (cpl_hdr_valid),
      .ob_cpl_hdr_ready_o (cpl_hdr_ready),
      .ob_cpl_hdr_i       (cpl_desc),
      .ob_cpl_data_valid_i(cpl_data_valid),
      .ob_cpl_data_ready_o(cpl_data_ready),
      .ob_cpl_data_i      (cpl_beat),
      .ob_cpl_flush_i     (cpl_flush),
      .ob_cpl_hold_i      (cpl_hold_host_q[1]),
      .ob_restart_o       (ob_restart),
      .link_clk_i         (link_clk_gated),
      .link_rst_ni        (link_rst_n),
      .l_restart_o        (l_restart),
      .l_p_count_o        (),
      .l_burst_valid_o    (burst_valid),
      .l_burst_ready_i    (burst_ready),
      .l_burst_o          (burst),
      .l_burst_np_stamp_o (burst_np_stamp),
      .l_burst_cpl_stamp_o(burst_cpl_stamp),
      .l_strb_valid_o     (strb_valid),
      .l_strb_ready_i     (strb_ready),
      .l_strb_o           (strb),
      .l_strb_last_o      (strb_last),
      .l_data_valid_o     (data_valid),
      .l_data_ready_i     (data_ready),
      .l_data_o           (data),
      .l_np_valid_o       (l_np_valid),
      .l_np_ready_i       (l_np_ready),
      .l_np_o             (l_np),
      .l_np_stamp_o       (np_stamp),
      .l_cpl_valid_o      (l_cpl_valid),
      .l_cpl_ready_i      (l_cpl_ready),
      .l_cpl_o            (l_cpl),
      .l_cpl_stamp_o      (cpl_stamp),
      .l_cpl_data_valid_o (l_cpl_data_valid),
      .l_cpl_data_ready_i (l_cpl_data_ready),
      .l_cpl_data_o       (cpl_data)
  );

  assign hdr_avail  = tx_hdr_avail;
  assign data_avail = tx_data_avail;

  onx_ord_ob_arb #(
      .STAMP_W    (STAMP_W),
      .NP_ENTRIES (NP_ENTRIES),
      .CPL_HDRS   (CPL_HDRS),
      .TRACK_DEPTH(TRACK_DEPTH),
      .STALL_UNIT (STALL_UNIT)
  ) u_arb (
      .link_clk_i       (link_clk_gated),
      .link_rst_ni      (link_rst_n),
      .test_mode_i      (1'b0),
      .mps_i            (size_code_e'(mps)),
      .root_port_id_i   (root_port_id),
      .stall_limit_i    (stall_limit),
      .dl_state_i       (dl_state_e'(dl_state)),
      .tx_block_i       (tx_block),
      .p_hold_i         (1'b0),
      .contain_i        (contain),
      .restart_i        (l_restart),
      .burst_valid_i    (burst_valid),
      .burst_ready_o    (burst_ready),
      .burst_i          (burst),
      .burst_np_stamp_i (burst_np_stamp),
      .burst_cpl_stamp_i(burst_cpl_stamp),
      .strb_valid_i     (strb_valid),
      .strb_ready_o     (strb_ready),
      .strb_i           (strb),
      .strb_last_i      (strb_last),
      .data_valid_i     (data_valid),
      .data_ready_o     (data_ready),
      .data_i           (data),
      .np_valid_i       (l_np_valid),
      .np_ready_o       (l_np_ready),
      .np_i             (l_np),
      .np_stamp_i       (np_stamp),
      .cpl_valid_i      (l_cpl_valid),
      .cpl_ready_o      (l_cpl_ready),
      .cpl_i            (l_cpl),
      .cpl_stamp_i      (cpl_stamp),
      .cpl_data_valid_i (l_cpl_data_valid),
      .cpl_data_ready_o (l_cpl_data_ready),
      .cpl_data_i       (cpl_data),
      .tx_hdr_avail_i   (hdr_avail),
      .tx_data_avail_i  (data_avail),
      .tx_commit_valid_o(tx_commit_valid),
      .tx_commit_cls_o  (commit_cls),
      .tx_commit_data_o (tx_commit_data),
      .tl_tx_valid_o    (tl_tx_valid),
      .tl_tx_ready_i    (tl_tx_ready),
      .tl_tx_beat_o     (beat),
      .tl_tx_dws_o      (tl_tx_dws),
      .tl_tx_abort_o    (tl_tx_abort),
      .tx_pending_o     (tx_pending),
      .p_retire_o       (),
      .p_retired_o      (),
      .discard_o        (discard),
      .stall_o          (stall)
  );

  assign tx_commit_cls = commit_cls;
  assign tl_tx_sop = beat.sop;
  assign tl_tx_eop = beat.eop;
  assign tl_tx_last_dws = beat.last_dws;
  assign tl_tx_data = beat.data;

endmodule
