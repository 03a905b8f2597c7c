// onx_axi_slv with two onx_tag trackers: the outbound read path of two ports, with the link side
// left to cocotb
module tb_r_bound
  import onx_pkg::*;
#(
    localparam int unsigned NUM_PORTS = 2
) (
    input  logic                                        aclk,
    input  logic                                        aresetn,
    input  logic                                        s_axi_awvalid,
    output logic                                        s_axi_awready,
    input  logic [                      S_AXI_ID_W-1:0] s_axi_awid,
    input  logic [                      AXI_ADDR_W-1:0] s_axi_awaddr,
    input  logic [                                 7:0] s_axi_awlen,
    input  logic [                                 2:0] s_axi_awsize,
    input  logic [                                 1:0] s_axi_awburst,
    input  logic                                        s_axi_awlock,
    input  logic [                                 3:0] s_axi_awcache,
    input  logic [                                 2:0] s_axi_awprot,
    input  logic [                                 3:0] s_axi_awqos,
    input  logic                                        s_axi_wvalid,
    output logic                                        s_axi_wready,
    input  logic [                     HOST_DATA_W-1:0] s_axi_wdata,
    input  logic [                     HOST_STRB_W-1:0] s_axi_wstrb,
    input  logic                                        s_axi_wlast,
    output logic                                        s_axi_bvalid,
    input  logic                                        s_axi_bready,
    output logic [                      S_AXI_ID_W-1:0] s_axi_bid,
    output logic [                                 1:0] s_axi_bresp,
    input  logic                                        s_axi_arvalid,
    output logic                                        s_axi_arready,
    input  logic [                      S_AXI_ID_W-1:0] s_axi_arid,
    input  logic [                      AXI_ADDR_W-1:0] s_axi_araddr,
    input  logic [                                 7:0] s_axi_arlen,
    input  logic [                                 2:0] s_axi_arsize,
    input  logic [                                 1:0] s_axi_arburst,
    input  logic                                        s_axi_arlock,
    input  logic [                                 3:0] s_axi_arcache,
    input  logic [                                 2:0] s_axi_arprot,
    input  logic [                                 3:0] s_axi_arqos,
    output logic                                        s_axi_rvalid,
    input  logic                                        s_axi_rready,
    output logic [                      S_AXI_ID_W-1:0] s_axi_rid,
    output logic [                     HOST_DATA_W-1:0] s_axi_rdata,
    output logic [                                 1:0] s_axi_rresp,
    output logic                                        s_axi_rlast,
    input  logic [               $bits(host_cfg_t)-1:0] host_cfg,
    input  logic [NUM_PORTS*$bits(port_host_cfg_t)-1:0] port_cfg,
    input  logic [                       NUM_PORTS-1:0] contain,
    // link side of each tracker
    output logic [                       NUM_PORTS-1:0] ob_np_valid,
    input  logic [                       NUM_PORTS-1:0] ob_np_ready,
    output logic [        NUM_PORTS*$bits(ob_np_t)-1:0] ob_np,
    input  logic [                       NUM_PORTS-1:0] ib_cpl_valid,
    output logic [                       NUM_PORTS-1:0] ib_cpl_ready,
    input  logic [    NUM_PORTS*$bits(host_beat_t)-1:0] ib_cpl,
    input  logic [      NUM_PORTS*$bits(tlp_hdr_t)-1:0] ib_cpl_hdr
);

  bit clocks_on = 1'b0;
  wire aclk_gated = aclk & clocks_on;

  port_host_cfg_t port_cfg_a[NUM_PORTS];
  logic port_ready_a[NUM_PORTS];
  logic contain_a[NUM_PORTS];
  logic ob_restart_a[NUM_PORTS];
  logic ob_p_data_valid_a[NUM_PORTS];
  logic ob_p_data_ready_a[NUM_PORTS];
  ob_word_t ob_p_data_a[NUM_PORTS];
  logic ob_p_hdr_valid_a[NUM_PORTS];
  logic ob_p_hdr_ready_a[NUM_PORTS];
  ob_burst_t ob_p_hdr_a[NUM_PORTS];
  logic [7:0] ob_p_words_free_a[NUM_PORTS];
  logic [5:0] ob_p_hdrs_free_a[NUM_PORTS];
  logic tag_req_valid_a[NUM_PORTS];
  logic tag_req_ready_a[NUM_PORTS];
  tag_req_t tag_req_a[NUM_PORTS];
  logic tag_r_valid_a[NUM_PORTS];
  logic tag_r_ready_a[NUM_PORTS];
  axi_r_t tag_r_a[NUM_PORTS];
  logic tag_b_valid_a[NUM_PORTS];
  logic tag_b_ready_a[NUM_PORTS];
  axi_b_t tag_b_a[NUM_PORTS];
  logic unused_posted;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : gen_port
    ob_np_t np;
    logic idle_unused;
    logic err_valid_unused;
    err_record_t err_unused;
    logic [3:0] evt_unused;

    assign port_cfg_a[p] = port_cfg[p*$bits(port_host_cfg_t)+:$bits(port_host_cfg_t)];
    assign port_ready_a[p] = !contain[p];
    assign contain_a[p] = contain[p];
    assign ob_restart_a[p] = 1'b0;
    assign ob_p_data_ready_a[p] = 1'b1;
    assign ob_p_hdr_ready_a[p] = 1'b1;
    assign ob_p_words_free_a[p] = 8'(OB_P_WORDS);
    assign ob_p_hdrs_free_a[p] = 6'(OB_P_BURSTS);
    assign ob_np[p*$bits(ob_np_t)+:$bits(ob_np_t)] = np;

    onx_tag #(
        .NUM_TAGS(256)
    ) u_tag (
        .aclk_i              (aclk_gated),
        .aresetn_i           (aresetn),
        .test_mode_i         (1'b0),
        .port_cfg_i          (port_cfg_a[p]),
        .host_cfg_i          (host_cfg_t'(host_cfg)),
        .root_port_id_i      (16'(p << 3)),
        .tag_req_valid_i     (tag_req_valid_a[p]),
        .tag_req_ready_o     (tag_req_ready_a[p]),
        .tag_req_i           (tag_req_a[p]),
        .ob_np_valid_o       (ob_np_valid[p]),
        .ob_np_ready_i       (ob_np_ready[p]),
        .ob_np_o             (np),
        .ib_cpl_valid_i      (ib_cpl_valid[p]),
        .ib_cpl_ready_o      (ib_cpl_ready[p]),
        .ib_cpl_i            (ib_cpl[p*$bits(host_beat_t)+:$bits(host_beat_t)]),
        .ib_cpl_hdr_i        (ib_cpl_hdr[p*$bits(tlp_hdr_t)+:$bits(tlp_hdr_t)]),
        .ib_cpl_clear_i      (1'b1),
        .ib_cpl_clear_valid_i(1'b0),
        .ib_cpl_clear_tag_i  ('0),
        .ib_cpl_abort_i      (1'b0),
        .ib_cpl_drop_i       (1'b0),
        .tag_r_valid_o       (tag_r_valid_a[p]),
        .tag_r_ready_i       (tag_r_ready_a[p]),
        .tag_r_o             (tag_r_a[p]),
        .tag_b_valid_o       (tag_b_valid_a[p]),
        .tag_b_ready_i       (tag_b_ready_a[p]),
        .tag_b_o             (tag_b_a[p]),
        .contain_i           (contain[p]),
        .tag_idle_o          (idle_unused),
        .err_valid_o         (err_valid_unused),
        .err_o               (err_unused),
        .evt_timeout_o       (evt_unused[0]),
        .evt_unexpected_o    (evt_unused[1]),
        .evt_retry_o         (evt_unused[2]),
        .evt_err_lost_o      (evt_unused[3])
    );
  end

  onx_axi_slv #(
      .NUM_PORTS(NUM_PORTS)
  ) u_slv (
      .aclk_i              (aclk_gated),
      .aresetn_i           (aresetn),
      .test_mode_i         (1'b0),
      .s_axi_awvalid_i     (s_axi_awvalid),
      .s_axi_awready_o     (s_axi_awready),
      .s_axi_awid_i        (s_axi_awid),
      .s_axi_awaddr_i      (s_axi_awaddr),
      .s_axi_awlen_i       (s_axi_awlen),
      .s_axi_awsize_i      (s_axi_awsize),
      .s_axi_awburst_i     (s_axi_awburst),
      .s_axi_awlock_i      (s_axi_awlock),
      .s_axi_awcache_i     (s_axi_awcache),
      .s_axi_awprot_i      (s_axi_awprot),
      .s_axi_awqos_i       (s_axi_awqos),
      .s_axi_wvalid_i      (s_axi_wvalid),
      .s_axi_wready_o      (s_axi_wready),
      .s_axi_wdata_i       (s_axi_wdata),
      .s_axi_wstrb_i       (s_axi_wstrb),
      .s_axi_wlast_i       (s_axi_wlast),
      .s_axi_bvalid_o      (s_axi_bvalid),
      .s_axi_bready_i      (s_axi_bready),
      .s_axi_bid_o         (s_axi_bid),
      .s_axi_bresp_o       (s_axi_bresp),
      .s_axi_arvalid_i     (s_axi_arvalid),
      .s_axi_arready_o     (s_axi_arready),
      .s_axi_arid_i        (s_axi_arid),
      .s_axi_araddr_i      (s_axi_araddr),
      .s_axi_arlen_i       (s_axi_arlen),
      .s_axi_arsize_i      (s_axi_arsize),
      .s_axi_arburst_i     (s_axi_arburst),
      .s_axi_arlock_i      (s_axi_arlock),
      .s_axi_arcache_i     (s_axi_arcache),
      .s_axi_arprot_i      (s_axi_arprot),
      .s_axi_arqos_i       (s_axi_arqos),
      .s_axi_rvalid_o      (s_axi_rvalid),
      .s_axi_rready_i      (s_axi_rready),
      .s_axi_rid_o         (s_axi_rid),
      .s_axi_rdata_o       (s_axi_rdata),
      .s_axi_rresp_o       (s_axi_rresp),
      .s_axi_rlast_o       (s_axi_rlast),
      .host_cfg_i          (host_cfg_t'(host_cfg)),
      .port_cfg_i          (port_cfg_a),
      .port_ready_i        (port_ready_a),
      .refuse_i            (contain_a),
      .ob_restart_i        (ob_restart_a),
      .ob_p_data_valid_o   (ob_p_data_valid_a),
      .ob_p_data_ready_i   (ob_p_data_ready_a),
      .ob_p_data_o         (ob_p_data_a),
      .ob_p_hdr_valid_o    (ob_p_hdr_valid_a),
      .ob_p_hdr_ready_i    (ob_p_hdr_ready_a),
      .ob_p_hdr_o          (ob_p_hdr_a),
      .ob_p_words_free_i   (ob_p_words_free_a),
      .ob_p_hdrs_free_i    (ob_p_hdrs_free_a),
      .tag_req_valid_o     (tag_req_valid_a),
      .tag_req_ready_i     (tag_req_ready_a),
      .tag_req_o           (tag_req_a),
      .tag_r_valid_i       (tag_r_valid_a),
      .tag_r_ready_o       (tag_r_ready_a),
      .tag_r_i             (tag_r_a),
      .tag_b_valid_i       (tag_b_valid_a),
      .tag_b_ready_o       (tag_b_ready_a),
      .tag_b_i             (tag_b_a),
      .rootcfg_req_valid_o (),
      .rootcfg_req_ready_i (1'b1),
      .rootcfg_req_write_o (),
      .rootcfg_req_device_o(),
      .rootcfg_req_func_o  (),
      .rootcfg_req_dword_o (),
      .rootcfg_req_be_o    (),
      .rootcfg_req_wdata_o (),
      .rootcfg_req_id_o    (),
      .rootcfg_rsp_valid_i (1'b0),
      .rootcfg_rsp_ready_o (),
      .rootcfg_rsp_rdata_i ('0),
      .rootcfg_rsp_resp_i  ('0)
  );

  assign unused_posted = ^{ob_p_data_valid_a[0], ob_p_hdr_valid_a[0]};

endmodule
