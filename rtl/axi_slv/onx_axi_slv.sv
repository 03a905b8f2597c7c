`include "onx_assert.svh"

module onx_axi_slv
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2
) (
    input logic aclk_i,
    input logic aresetn_i,
    input logic test_mode_i,

    input  logic                   s_axi_awvalid_i,
    output logic                   s_axi_awready_o,
    input  logic [ S_AXI_ID_W-1:0] s_axi_awid_i,
    input  logic [ AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input  logic [            7:0] s_axi_awlen_i,
    input  logic [            2:0] s_axi_awsize_i,
    input  logic [            1:0] s_axi_awburst_i,
    input  logic                   s_axi_awlock_i,
    input  logic [            3:0] s_axi_awcache_i,
    input  logic [            2:0] s_axi_awprot_i,
    input  logic [            3:0] s_axi_awqos_i,
    input  logic                   s_axi_wvalid_i,
    output logic                   s_axi_wready_o,
    input  logic [HOST_DATA_W-1:0] s_axi_wdata_i,
    input  logic [HOST_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                   s_axi_wlast_i,
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    output logic [ S_AXI_ID_W-1:0] s_axi_bid_o,
    output logic [            1:0] s_axi_bresp_o,
    input  logic                   s_axi_arvalid_i,
    output logic                   s_axi_arready_o,
    input  logic [ S_AXI_ID_W-1:0] s_axi_arid_i,
    input  logic [ AXI_ADDR_W-1:0] s_axi_araddr_i,
    input  logic [            7:0] s_axi_arlen_i,
    input  logic [            2:0] s_axi_arsize_i,
    input  logic [            1:0] s_axi_arburst_i,
    input  logic                   s_axi_arlock_i,
    input  logic [            3:0] s_axi_arcache_i,
    input  logic [            2:0] s_axi_arprot_i,
    input  logic [            3:0] s_axi_arqos_i,
    output logic                   s_axi_rvalid_o,
    input  logic                   s_axi_rready_i,
    output logic [ S_AXI_ID_W-1:0] s_axi_rid_o,
    output logic [HOST_DATA_W-1:0] s_axi_rdata_o,
    output logic [            1:0] s_axi_rresp_o,
    output logic                   s_axi_rlast_o,

    input host_cfg_t      host_cfg_i,
    input port_host_cfg_t port_cfg_i  [NUM_PORTS],
    // per port: requests may be forwarded, and the port refuses (contained, or released with its
    // data link not yet active again), so its posted bursts are dropped and its responses go first
    input logic           port_ready_i[NUM_PORTS],
    input logic           refuse_i    [NUM_PORTS],
    input logic           ob_restart_i[NUM_PORTS],

    output logic            ob_p_data_valid_o[NUM_PORTS],
    input  logic            ob_p_data_ready_i[NUM_PORTS],
    output ob_word_t        ob_p_data_o      [NUM_PORTS],
    output logic            ob_p_hdr_valid_o [NUM_PORTS],
    input  logic            ob_p_hdr_ready_i [NUM_PORTS],
    output ob_burst_t       ob_p_hdr_o       [NUM_PORTS],
    input  logic      [7:0] ob_p_words_free_i[NUM_PORTS],
    input  logic      [5:0] ob_p_hdrs_free_i [NUM_PORTS],

    output logic     tag_req_valid_o[NUM_PORTS],
    input  logic     tag_req_ready_i[NUM_PORTS],
    output tag_req_t tag_req_o      [NUM_PORTS],
    input  logic     tag_r_valid_i  [NUM_PORTS],
    output logic     tag_r_ready_o  [NUM_PORTS],
    input  axi_r_t   tag_r_i        [NUM_PORTS],
    input  logic     tag_b_valid_i  [NUM_PORTS],
    output logic     tag_b_ready_o  [NUM_PORTS],
    input  axi_b_t   tag_b_i        [NUM_PORTS],

    output logic                  rootcfg_req_valid_o,
    input  logic                  rootcfg_req_ready_i,
    output logic                  rootcfg_req_write_o,
    output logic [           4:0] rootcfg_req_device_o,
    output logic [           2:0] rootcfg_req_func_o,
    output logic [           9:0] rootcfg_req_dword_o,
    output logic [           3:0] rootcfg_req_be_o,
    output logic [      DW_W-1:0] rootcfg_req_wdata_o,
    output logic [S_AXI_ID_W-1:0] rootcfg_req_id_o,
    input  logic                  rootcfg_rsp_valid_i,
    output logic                  rootcfg_rsp_ready_o,
    input  logic [      DW_W-1:0] rootcfg_rsp_rdata_i,
    input  logic [           1:0] rootcfg_rsp_resp_i
);

  localparam int unsigned OWED_W = $clog2(MAX_OWED_R_BEATS + 1);
  localparam logic [OWED_W-1:0] OWED_R_ACCEPT = OWED_W'(MAX_OWED_R_BEATS - 256);
  localparam logic [OWED_W-1:0] OWED_W_ACCEPT = OWED_W'(MAX_OWED_W_BEATS - 256);
  localparam int unsigned R_SOURCES = NUM_PORTS + 2;
  localparam int unsigned B_SOURCES = NUM_PORTS + 3;
  localparam int unsigned R_SOURCE_W = $clog2(R_SOURCES);
  localparam int unsigned B_SOURCE_W = $clog2(B_SOURCES);
  localparam int unsigned R_ROOT = NUM_PORTS;
  localparam int unsigned R_ERROR = NUM_PORTS + 1;
  localparam int unsigned B_ROOT = NUM_PORTS;
  localparam int unsigned B_ERROR = NUM_PORTS + 1;
  localparam int unsigned B_POSTED = NUM_PORTS + 2;
  localparam int unsigned CFG_WRITES = 4;

  // per-port configuration fields
  logic err_okay[NUM_PORTS];
  size_code_e mrrs[NUM_PORTS];
  logic [7:0] secondary_bus[NUM_PORTS];
  logic [7:0] subordinate_bus[NUM_PORTS];
  window_t window[NUM_WINDOWS];
  logic [PAGE_W-1:0] mrrs_mask[NUM_PORTS];

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port_cfg
    assign err_okay[p] = port_cfg_i[p].err_okay;
    assign mrrs[p] = port_cfg_i[p].mrrs;
    assign secondary_bus[p] = port_cfg_i[p].secondary_bus;
    assign subordinate_bus[p] = port_cfg_i[p].subordinate_bus;
  end

  onx_axi_slv_cfg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_cfg (
      .clk_i       (aclk_i),
      .rst_ni      (aresetn_i),
      .window_cfg_i(host_cfg_i.window),
      .mrrs_i      (mrrs),
      .window_o    (window),
      .mrrs_mask_o (mrrs_mask)
  );

  // nothing is accepted until the first cycle after reset
  logic alive_q;
  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  logic aw_dec_valid;
  logic aw_dec_ready;
  dec_req_t aw_dec;

  // a burst is taken only while 256 more beats would still fit under the limit
  logic [OWED_W-1:0] owed_r_q;
  logic [OWED_W-1:0] owed_w_q;
  logic [OWED_W-1:0] owed_r_d;
  logic [OWED_W-1:0] owed_w_d;
  logic ar_accept_q;
  logic aw_accept_q;
  logic ar_take;
  logic aw_take;
  logic r_take;
  logic w_beat;

  // an aw owes its beats from the cycle it goes, which its handshake follows
  assign ar_take = s_axi_arvalid_i && s_axi_arready_o;
  assign aw_take = aw_dec_valid && aw_dec_ready;
  assign r_take  = s_axi_rvalid_o && s_axi_rready_i;

  always_comb begin
    owed_r_d = owed_r_q;
    if (ar_take) begin
      owed_r_d = owed_r_d + OWED_W'(s_axi_arlen_i) + OWED_W'(1);
    end
    if (r_take) begin
      owed_r_d = owed_r_d - OWED_W'(1);
    end
    owed_w_d = owed_w_q;
    if (aw_take) begin
      owed_w_d = owed_w_d + OWED_W'(aw_dec.len) + OWED_W'(1);
    end
    if (w_beat) begin
      owed_w_d = owed_w_d - OWED_W'(1);
    end
  end

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      owed_r_q <= '0;
      owed_w_q <= '0;
      ar_accept_q <= 1'b0;
      aw_accept_q <= 1'b0;
    end else begin
      owed_r_q <= owed_r_d;
      owed_w_q <= owed_w_d;
      ar_accept_q <= owed_r_d <= OWED_R_ACCEPT;
      aw_accept_q <= owed_w_d <= OWED_W_ACCEPT;
    end
  end

  // address decode
  ax_req_t ar;
  ax_req_t aw;
  logic ar_dec_valid;
  logic ar_dec_ready;
  dec_req_t ar_dec;

  assign ar = '{
          id: s_axi_arid_i,
          addr: s_axi_araddr_i,
          len: s_axi_arlen_i,
          size: s_axi_arsize_i,
          burst: s_axi_arburst_i
      };
  assign aw = '{
          id: s_axi_awid_i,
          addr: s_axi_awaddr_i,
          len: s_axi_awlen_i,
          size: s_axi_awsize_i,
          burst: s_axi_awburst_i
      };

  onx_axi_slv_decode #(
      .NUM_PORTS(NUM_PORTS)
  ) u_ar_decode (
      .clk_i            (aclk_i),
      .rst_ni           (aresetn_i),
      .accept_i         (alive_q && ar_accept_q),
      .ax_valid_i       (s_axi_arvalid_i),
      .ax_ready_o       (s_axi_arready_o),
      .ax_i             (ar),
      .window_i         (window),
      .ecam_enable_i    (host_cfg_i.ecam_enable),
      .ecam_base_i      (host_cfg_i.ecam_base[AXI_ADDR_W-1:ECAM_W]),
      .root_bus_i       (host_cfg_i.root_bus),
      .secondary_bus_i  (secondary_bus),
      .subordinate_bus_i(subordinate_bus),
      .out_valid_o      (ar_dec_valid),
      .out_ready_i      (ar_dec_ready),
      .out_o            (ar_dec)
  );

  // an aw is accepted only once it goes to its target, with its space reserved
  onx_axi_slv_decode #(
      .NUM_PORTS  (NUM_PORTS),
      .LATE_ACCEPT(1'b1)
  ) u_aw_decode (
      .clk_i            (aclk_i),
      .rst_ni           (aresetn_i),
      .accept_i         (alive_q && aw_accept_q),
      .ax_valid_i       (s_axi_awvalid_i),
      .ax_ready_o       (s_axi_awready_o),
      .ax_i             (aw),
      .window_i         (window),
      .ecam_enable_i    (host_cfg_i.ecam_enable),
      .ecam_base_i      (host_cfg_i.ecam_base[AXI_ADDR_W-1:ECAM_W]),
      .root_bus_i       (host_cfg_i.root_bus),
      .secondary_bus_i  (secondary_bus),
      .subordinate_bus_i(subordinate_bus),
      .out_valid_o      (aw_dec_valid),
      .out_ready_i      (aw_dec_ready),
      .out_o            (aw_dec)
  );

  // same-id ordering
  target_t rd_check_target;
  logic rd_blocked;
  logic rd_issue;
  target_t wr_check_target;
  logic wr_blocked;
  logic wr_full;
  logic wr_issue;
  logic wr_claim;
  logic [S_AXI_ID_W-1:0] wr_claim_id;
  target_t wr_claim_target;
  logic wr_drained;
  logic rd_full;
  logic rd_drained;
  target_t r_target;
  target_t b_target;
  logic [R_SOURCE_W-1:0] r_source;
  logic [B_SOURCE_W-1:0] b_source;

  onx_axi_slv_id_track u_rd_track (
      .clk_i          (aclk_i),
      .rst_ni         (aresetn_i),
      .check_id_i     (ar_dec.id),
      .check_target_i (rd_check_target),
      .blocked_o      (rd_blocked),
      .full_o         (rd_full),
      .issue_i        (rd_issue),
      .claim_i        (1'b0),
      .claim_id_i     ('0),
      .claim_target_i ('0),
      .retire_i       (r_take && s_axi_rlast_o),
      .retire_id_i    (s_axi_rid_o),
      .retire_target_i(r_target),
      .drained_o      (rd_drained)
  );

  onx_axi_slv_id_track u_wr_track (
      .clk_i          (aclk_i),
      .rst_ni         (aresetn_i),
      .check_id_i     (aw_dec.id),
      .check_target_i (wr_check_target),
      .blocked_o      (wr_blocked),
      .full_o         (wr_full),
      .issue_i        (wr_issue),
      .claim_i        (wr_claim),
      .claim_id_i     (wr_claim_id),
      .claim_target_i (wr_claim_target),
      .retire_i       (s_axi_bvalid_o && s_axi_bready_i),
      .retire_id_i    (s_axi_bid_o),
      .retire_target_i(b_target),
      .drained_o      (wr_drained)
  );

  always_comb begin
    if (32'(r_source) == R_ROOT) begin
      r_target = TARGET_ROOT;
    end else if (32'(r_source) == R_ERROR) begin
      r_target = TARGET_ERROR;
    end else begin
      r_target = target_t'(r_source);
    end
    if (32'(b_source) == B_ROOT) begin
      b_target = TARGET_ROOT;
    end else if (32'(b_source) == B_ERROR) begin
      b_target = TARGET_ERROR;
    end else if (32'(b_source) == B_POSTED) begin
      b_target = TARGET_POSTED;
    end else begin
      b_target = target_t'(b_source);
    end
  end

  // read requests
  logic split_valid[NUM_PORTS];
  logic split_ready[NUM_PORTS];
  tag_req_t split[NUM_PORTS];
  logic root_read_valid;
  logic root_read_ready;
  root_req_t root_read;
  logic err_read_valid;
  logic err_read_ready;
  err_read_t err_read;

  onx_axi_slv_rd_path #(
      .NUM_PORTS(NUM_PORTS)
  ) u_rd_path (
      .clk_i         (aclk_i),
      .rst_ni        (aresetn_i),
      .test_mode_i   (test_mode_i),
      .dec_valid_i   (ar_dec_valid),
      .dec_ready_o   (ar_dec_ready),
      .dec_i         (ar_dec),
      .port_ready_i  (port_ready_i),
      .err_okay_i    (err_okay),
      .mrrs_mask_i   (mrrs_mask),
      .check_target_o(rd_check_target),
      .blocked_i     (rd_blocked),
      .issue_o       (rd_issue),
      .req_valid_o   (split_valid),
      .req_ready_i   (split_ready),
      .req_o         (split),
      .root_valid_o  (root_read_valid),
      .root_ready_i  (root_read_ready),
      .root_o        (root_read),
      .err_valid_o   (err_read_valid),
      .err_ready_i   (err_read_ready),
      .err_o         (err_read)
  );

  // write requests
  logic cmd_valid;
  logic cmd_ready;
  dec_req_t cmd;
  logic word_release[NUM_PORTS];
  logic hdr_release[NUM_PORTS];
  logic cfg_release[NUM_PORTS];
  logic cfg_order_valid[NUM_PORTS];
  logic cfg_order_pop[NUM_PORTS];
  cfg_order_t cfg_order[NUM_PORTS];
  logic root_release;
  logic park_release;
  logic park_done;
  logic post_b_valid;
  logic post_b_ready;
  post_b_t post_b;
  logic cfg_write_valid[NUM_PORTS];
  logic cfg_write_ready[NUM_PORTS];
  tag_req_t cfg_write[NUM_PORTS];
  logic root_write_valid;
  logic root_write_ready;
  root_req_t root_write;
  logic err_write_valid;
  logic err_write_ready;
  axi_b_t err_write;

  onx_axi_slv_wr_disp #(
      .NUM_PORTS(NUM_PORTS),
      .CFG_DEPTH(CFG_WRITES)
  ) u_wr_disp (
      .clk_i         (aclk_i),
      .rst_ni        (aresetn_i),
      .test_mode_i   (test_mode_i),
      .dec_valid_i   (aw_dec_valid),
      .dec_ready_o   (aw_dec_ready),
      .dec_i         (aw_dec),
      .port_ready_i  (port_ready_i),
      .err_okay_i    (err_okay),
      .refuse_i      (refuse_i),
      .words_free_i  (ob_p_words_free_i),
      .hdrs_free_i   (ob_p_hdrs_free_i),
      .word_release_i(word_release),
      .hdr_release_i (hdr_release),
      .cfg_release_i (cfg_release),
      .root_release_i(root_release),
      .check_target_o(wr_check_target),
      .blocked_i     (wr_blocked),
      .full_i        (wr_full),
      .issue_o       (wr_issue),
      .drained_i     (wr_drained),
      .drained_id_i  (s_axi_bid_o),
      .claim_o       (wr_claim),
      .claim_id_o    (wr_claim_id),
      .claim_target_o(wr_claim_target),
      .park_release_o(park_release),
      .park_done_i   (park_done),
      .cmd_valid_o   (cmd_valid),
      .cmd_ready_i   (cmd_ready),
      .cmd_o         (cmd)
  );

  onx_axi_slv_wr_data #(
      .NUM_PORTS(NUM_PORTS),
      .CFG_DEPTH(CFG_WRITES)
  ) u_wr_data (
      .clk_i            (aclk_i),
      .rst_ni           (aresetn_i),
      .test_mode_i      (test_mode_i),
      .accept_i         (alive_q),
      .w_valid_i        (s_axi_wvalid_i),
      .w_ready_o        (s_axi_wready_o),
      .w_i              ('{data: s_axi_wdata_i, strb: s_axi_wstrb_i, last: s_axi_wlast_i}),
      .beat_o           (w_beat),
      .cmd_valid_i      (cmd_valid),
      .cmd_ready_o      (cmd_ready),
      .cmd_i            (cmd),
      .park_release_i   (park_release),
      .park_done_o      (park_done),
      .refuse_i         (refuse_i),
      .ob_restart_i     (ob_restart_i),
      .err_okay_i       (err_okay),
      .ob_p_data_valid_o(ob_p_data_valid_o),
      .ob_p_data_ready_i(ob_p_data_ready_i),
      .ob_p_data_o      (ob_p_data_o),
      .ob_p_hdr_valid_o (ob_p_hdr_valid_o),
      .ob_p_hdr_ready_i (ob_p_hdr_ready_i),
      .ob_p_hdr_o       (ob_p_hdr_o),
      .word_release_o   (word_release),
      .hdr_release_o    (hdr_release),
      .post_b_valid_o   (post_b_valid),
      .post_b_ready_i   (post_b_ready),
      .post_b_o         (post_b),
      .cfg_valid_o      (cfg_write_valid),
      .cfg_ready_i      (cfg_write_ready),
      .cfg_o            (cfg_write),
      .cfg_order_valid_o(cfg_order_valid),
      .cfg_order_pop_i  (cfg_order_pop),
      .cfg_order_o      (cfg_order),
      .cfg_release_o    (cfg_release),
      .root_valid_o     (root_write_valid),
      .root_ready_i     (root_write_ready),
      .root_o           (root_write),
      .err_valid_o      (err_write_valid),
      .err_ready_i      (err_write_ready),
      .err_o            (err_write)
  );

  // requests to each port's tag tracker
  // The tracker places a read's later requests relative to its first, so a configuration write
  // waits for the last request of the read burst in progress.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_tag_req
    logic [1:0] ready;
    logic [$bits(tag_req_t)-1:0] source[2];
    logic unused_source;

    assign source[0] = split[p];
    assign source[1] = cfg_write[p];
    assign split_ready[p] = ready[0];
    assign cfg_write_ready[p] = ready[1];

    onx_axi_slv_merge #(
        .SOURCES(2),
        .WIDTH  ($bits(tag_req_t))
    ) u_merge (
        .clk_i       (aclk_i),
        .rst_ni      (aresetn_i),
        .in_valid_i  ({cfg_write_valid[p], split_valid[p]}),
        .in_ready_o  (ready),
        .in_data_i   (source),
        .in_urgent_i (2'b00),
        .in_last_i   ({1'b1, split[p].last}),
        .out_valid_o (tag_req_valid_o[p]),
        .out_ready_i (tag_req_ready_i[p]),
        .out_data_o  (tag_req_o[p]),
        .out_source_o(unused_source)
    );
  end

  // root-bus configuration target
  logic root_r_valid;
  logic root_r_ready;
  axi_r_t root_r;
  logic root_b_valid;
  logic root_b_ready;
  axi_b_t root_b;
  root_req_t rootcfg_req;

  onx_axi_slv_root u_root (
      .clk_i          (aclk_i),
      .rst_ni         (aresetn_i),
      .test_mode_i    (test_mode_i),
      .read_valid_i   (root_read_valid),
      .read_ready_o   (root_read_ready),
      .read_i         (root_read),
      .write_valid_i  (root_write_valid),
      .write_ready_o  (root_write_ready),
      .write_i        (root_write),
      .write_release_o(root_release),
      .req_valid_o    (rootcfg_req_valid_o),
      .req_ready_i    (rootcfg_req_ready_i),
      .req_o          (rootcfg_req),
      .rsp_valid_i    (rootcfg_rsp_valid_i),
      .rsp_ready_o    (rootcfg_rsp_ready_o),
      .rsp_rdata_i    (rootcfg_rsp_rdata_i),
      .rsp_resp_i     (rootcfg_rsp_resp_i),
      .r_valid_o      (root_r_valid),
      .r_ready_i      (root_r_ready),
      .r_o            (root_r),
      .b_valid_o      (root_b_valid),
      .b_ready_i      (root_b_ready),
      .b_o            (root_b)
  );

  assign rootcfg_req_write_o = rootcfg_req.write;
  assign rootcfg_req_device_o = rootcfg_req.device;
  assign rootcfg_req_func_o = rootcfg_req.func;
  assign rootcfg_req_dword_o = rootcfg_req.dword;
  assign rootcfg_req_be_o = rootcfg_req.be;
  assign rootcfg_req_wdata_o = rootcfg_req.wdata;
  assign rootcfg_req_id_o = rootcfg_req.id;

  // error responder
  logic   err_r_valid;
  logic   err_r_ready;
  axi_r_t err_r;
  logic   err_b_valid;
  logic   err_b_ready;
  axi_b_t err_b;

  onx_axi_slv_err u_err (
      .clk_i        (aclk_i),
      .rst_ni       (aresetn_i),
      .test_mode_i  (test_mode_i),
      .read_valid_i (err_read_valid),
      .read_ready_o (err_read_ready),
      .read_i       (err_read),
      .write_valid_i(err_write_valid),
      .write_ready_o(err_write_ready),
      .write_i      (err_write),
      .r_valid_o    (err_r_valid),
      .r_ready_i    (err_r_ready),
      .r_o          (err_r),
      .b_valid_o    (err_b_valid),
      .b_ready_i    (err_b_ready),
      .b_o          (err_b)
  );

  // r merge, error beats and a refusing port's beats first between bursts
  logic [R_SOURCES-1:0] r_valid;
  logic [R_SOURCES-1:0] r_ready;
  logic [R_SOURCES-1:0] r_urgent;
  logic [R_SOURCES-1:0] r_last;
  logic [$bits(axi_r_t)-1:0] r_data[R_SOURCES];
  axi_r_t r_out;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_tag_r
    axi_r_t data;
    logic   skid_ready;

    assign tag_r_ready_o[p] = skid_ready && alive_q;

    onx_skid #(
        .WIDTH($bits(axi_r_t))
    ) u_skid (
        .clk_i      (aclk_i),
        .rst_ni     (aresetn_i),
        .in_valid_i (tag_r_valid_i[p] && alive_q),
        .in_ready_o (skid_ready),
        .in_data_i  (tag_r_i[p]),
        .out_valid_o(r_valid[p]),
        .out_ready_i(r_ready[p]),
        .out_data_o (data)
    );

    assign r_data[p]   = data;
    assign r_urgent[p] = refuse_i[p];
    assign r_last[p]   = data.last;
  end

  assign r_valid[R_ROOT] = root_r_valid;
  assign root_r_ready = r_ready[R_ROOT];
  assign r_data[R_ROOT] = root_r;
  assign r_urgent[R_ROOT] = 1'b0;
  assign r_last[R_ROOT] = root_r.last;
  assign r_valid[R_ERROR] = err_r_valid;
  assign err_r_ready = r_ready[R_ERROR];
  assign r_data[R_ERROR] = err_r;
  assign r_urgent[R_ERROR] = 1'b1;
  assign r_last[R_ERROR] = err_r.last;

  onx_axi_slv_merge #(
      .SOURCES(R_SOURCES),
      .WIDTH  ($bits(axi_r_t))
  ) u_r_merge (
      .clk_i       (aclk_i),
      .rst_ni      (aresetn_i),
      .in_valid_i  (r_valid),
      .in_ready_o  (r_ready),
      .in_data_i   (r_data),
      .in_urgent_i (r_urgent),
      .in_last_i   (r_last),
      .out_valid_o (s_axi_rvalid_o),
      .out_ready_i (s_axi_rready_i),
      .out_data_o  (r_out),
      .out_source_o(r_source)
  );

  assign s_axi_rid_o   = r_out.id;
  assign s_axi_rdata_o = r_out.data;
  assign s_axi_rresp_o = r_out.resp;
  assign s_axi_rlast_o = r_out.last;

  // b merge
  logic [B_SOURCES-1:0] b_valid;
  logic [B_SOURCES-1:0] b_ready;
  logic [B_SOURCES-1:0] b_urgent;
  logic [$bits(axi_b_t)-1:0] b_data[B_SOURCES];
  axi_b_t b_out;

  // configuration write responses in write order, the tracker's and the skipped writes' own
  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_tag_b
    axi_b_t data;
    axi_b_t in_data;
    logic   in_valid;
    logic   skid_ready;

    assign in_valid = alive_q && cfg_order_valid[p] && (cfg_order[p].empty || tag_b_valid_i[p]);
    assign in_data = cfg_order[p].empty ? '{id: cfg_order[p].id, resp: AXI_OKAY} : tag_b_i[p];
    assign tag_b_ready_o[p] = skid_ready && alive_q && cfg_order_valid[p] && !cfg_order[p].empty;
    assign cfg_order_pop[p] = skid_ready && in_valid;

    onx_skid #(
        .WIDTH($bits(axi_b_t))
    ) u_skid (
        .clk_i      (aclk_i),
        .rst_ni     (aresetn_i),
        .in_valid_i (in_valid),
        .in_ready_o (skid_ready),
        .in_data_i  (in_data),
        .out_valid_o(b_valid[p]),
        .out_ready_i(b_ready[p]),
        .out_data_o (data)
    );

    assign b_data[p]   = data;
    assign b_urgent[p] = refuse_i[p];
  end

  assign b_valid[B_ROOT] = root_b_valid;
  assign root_b_ready = b_ready[B_ROOT];
  assign b_data[B_ROOT] = root_b;
  assign b_urgent[B_ROOT] = 1'b0;
  assign b_valid[B_ERROR] = err_b_valid;
  assign err_b_ready = b_ready[B_ERROR];
  assign b_data[B_ERROR] = err_b;
  assign b_urgent[B_ERROR] = 1'b1;
  assign b_valid[B_POSTED] = post_b_valid;
  assign post_b_ready = b_ready[B_POSTED];
  assign b_data[B_POSTED] = post_b.b;
  assign b_urgent[B_POSTED] = post_b.urgent;

  onx_axi_slv_merge #(
      .SOURCES(B_SOURCES),
      .WIDTH  ($bits(axi_b_t))
  ) u_b_merge (
      .clk_i       (aclk_i),
      .rst_ni      (aresetn_i),
      .in_valid_i  (b_valid),
      .in_ready_o  (b_ready),
      .in_data_i   (b_data),
      .in_urgent_i (b_urgent),
      .in_last_i   ('1),
      .out_valid_o (s_axi_bvalid_o),
      .out_ready_i (s_axi_bready_i),
      .out_data_o  (b_out),
      .out_source_o(b_source)
  );

  assign s_axi_bid_o   = b_out.id;
  assign s_axi_bresp_o = b_out.resp;

  // exclusive accesses are performed as normal ones and answered OKAY, which reports failure
  logic unused_inputs;
  always_comb begin
    unused_inputs = ^{rd_full, rd_drained,s_axi_awlock_i, s_axi_awcache_i, s_axi_awprot_i, s_axi_awqos_i,
                      s_axi_arlock_i, s_axi_arcache_i, s_axi_arprot_i, s_axi_arqos_i,
                      host_cfg_i.ecam_base[ECAM_W-1:0], host_cfg_i.msi_base,
                      host_cfg_i.msi_limit, host_cfg_i.msi_enable, host_cfg_i.aclk_per_us};
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      unused_inputs ^= ^{port_cfg_i[p].port_enable, port_cfg_i[p].bus_master,
                         port_cfg_i[p].mem_enable, port_cfg_i[p].mps,
                         port_cfg_i[p].ten_bit_tag, port_cfg_i[p].ext_tag,
                         port_cfg_i[p].crs_sw_visible,
                         port_cfg_i[p].crs_retry_limit, port_cfg_i[p].cpl_timeout_us,
                         port_cfg_i[p].strict_write, port_cfg_i[p].ido_req,
                         port_cfg_i[p].ido_cpl};
    end
  end

  // every ready output waits for the first cycle after reset
  `ONX_ASSERT(
      ready_after_reset_a, aclk_i, aresetn_i,
      s_axi_awready_o || s_axi_wready_o || s_axi_arready_o || rootcfg_rsp_ready_o |-> alive_q)

  // owed beats
  `ONX_ASSERT(owed_r_limit_a, aclk_i, aresetn_i, owed_r_q <= OWED_W'(MAX_OWED_R_BEATS))
  `ONX_ASSERT(owed_w_limit_a, aclk_i, aresetn_i, owed_w_q <= OWED_W'(MAX_OWED_W_BEATS))
  `ONX_ASSERT(owed_r_beat_a, aclk_i, aresetn_i, r_take |-> owed_r_q != '0)
  `ONX_ASSERT(owed_w_beat_a, aclk_i, aresetn_i, w_beat |-> owed_w_q != '0)

  // axi channels
  `ONX_ASSERT_STABLE(r_stable_a, aclk_i, aresetn_i, s_axi_rvalid_o, s_axi_rready_i, {
                     s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o})
  `ONX_ASSERT_STABLE(b_stable_a, aclk_i, aresetn_i, s_axi_bvalid_o, s_axi_bready_i, {
                     s_axi_bid_o, s_axi_bresp_o})
  `ONX_ASSERT_KNOWN(r_valid_known_a, aclk_i, aresetn_i, s_axi_rvalid_o)
  `ONX_ASSERT_KNOWN(b_valid_known_a, aclk_i, aresetn_i, s_axi_bvalid_o)
  `ONX_ASSERT_KNOWN(ready_known_a, aclk_i, aresetn_i, {s_axi_awready_o, s_axi_wready_o,
                                                       s_axi_arready_o})

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port_assert
    `ONX_ASSERT(tag_ready_after_reset_a, aclk_i, aresetn_i,
                tag_r_ready_o[p] || tag_b_ready_o[p] |-> alive_q)
    `ONX_ASSERT(tag_b_owed_a, aclk_i, aresetn_i, tag_b_valid_i[p] |-> cfg_order_valid[p])
    `ONX_ASSERT(tag_b_id_a, aclk_i, aresetn_i,
                tag_b_valid_i[p] && tag_b_ready_o[p] |-> tag_b_i[p].id == cfg_order[p].id)
  end

endmodule
