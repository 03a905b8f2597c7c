`include "onx_assert.svh"

module onx_top
  import onx_pkg::*;
#(
    parameter int unsigned NUM_PORTS = 2,
    parameter int unsigned NUM_TAGS = 256,
    parameter int unsigned REPLAY_BYTES = 8192,
    parameter int unsigned MAX_PAYLOAD_BYTES = 512,
    parameter logic [15:0] VENDOR_ID = 16'hffff,
    parameter logic [15:0] DEVICE_ID = 16'h0000,
    parameter logic [7:0] REVISION_ID = 8'h00,
    parameter logic [23:0] CLASS_CODE = 24'h060400
) (
    // clocks and resets
    input logic aclk_i,
    input logic aresetn_i,
    input logic link_clk_i,
    input logic link_rst_ni,
    input logic aon_clk_i,
    input logic aon_rst_ni,
    input logic test_mode_i,

    // axi4 slave
    input logic [S_AXI_ID_W-1:0] s_axi_awid_i,
    input logic [AXI_ADDR_W-1:0] s_axi_awaddr_i,
    input logic [7:0] s_axi_awlen_i,
    input logic [2:0] s_axi_awsize_i,
    input logic [1:0] s_axi_awburst_i,
    input logic s_axi_awlock_i,
    input logic [3:0] s_axi_awcache_i,
    input logic [2:0] s_axi_awprot_i,
    input logic [3:0] s_axi_awqos_i,
    input logic s_axi_awvalid_i,
    output logic s_axi_awready_o,
    input logic [HOST_DATA_W-1:0] s_axi_wdata_i,
    input logic [HOST_STRB_W-1:0] s_axi_wstrb_i,
    input logic s_axi_wlast_i,
    input logic s_axi_wvalid_i,
    output logic s_axi_wready_o,
    output logic [S_AXI_ID_W-1:0] s_axi_bid_o,
    output logic [1:0] s_axi_bresp_o,
    output logic s_axi_bvalid_o,
    input logic s_axi_bready_i,
    input logic [S_AXI_ID_W-1:0] s_axi_arid_i,
    input logic [AXI_ADDR_W-1:0] s_axi_araddr_i,
    input logic [7:0] s_axi_arlen_i,
    input logic [2:0] s_axi_arsize_i,
    input logic [1:0] s_axi_arburst_i,
    input logic s_axi_arlock_i,
    input logic [3:0] s_axi_arcache_i,
    input logic [2:0] s_axi_arprot_i,
    input logic [3:0] s_axi_arqos_i,
    input logic s_axi_arvalid_i,
    output logic s_axi_arready_o,
    output logic [S_AXI_ID_W-1:0] s_axi_rid_o,
    output logic [HOST_DATA_W-1:0] s_axi_rdata_o,
    output logic [1:0] s_axi_rresp_o,
    output logic s_axi_rlast_o,
    output logic s_axi_rvalid_o,
    input logic s_axi_rready_i,

    // axi4 master
    output logic [M_AXI_ID_W-1:0] m_axi_awid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr_o,
    output logic [7:0] m_axi_awlen_o,
    output logic [2:0] m_axi_awsize_o,
    output logic [1:0] m_axi_awburst_o,
    output logic m_axi_awlock_o,
    output logic [3:0] m_axi_awcache_o,
    output logic [2:0] m_axi_awprot_o,
    output logic m_axi_awvalid_o,
    input logic m_axi_awready_i,
    output logic [HOST_DATA_W-1:0] m_axi_wdata_o,
    output logic [HOST_STRB_W-1:0] m_axi_wstrb_o,
    output logic m_axi_wlast_o,
    output logic m_axi_wvalid_o,
    input logic m_axi_wready_i,
    input logic [M_AXI_ID_W-1:0] m_axi_bid_i,
    input logic [1:0] m_axi_bresp_i,
    input logic m_axi_bvalid_i,
    output logic m_axi_bready_o,
    output logic [M_AXI_ID_W-1:0] m_axi_arid_o,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr_o,
    output logic [7:0] m_axi_arlen_o,
    output logic [2:0] m_axi_arsize_o,
    output logic [1:0] m_axi_arburst_o,
    output logic m_axi_arlock_o,
    output logic [3:0] m_axi_arcache_o,
    output logic [2:0] m_axi_arprot_o,
    output logic m_axi_arvalid_o,
    input logic m_axi_arready_i,
    input logic [M_AXI_ID_W-1:0] m_axi_rid_i,
    input logic [HOST_DATA_W-1:0] m_axi_rdata_i,
    input logic [1:0] m_axi_rresp_i,
    input logic m_axi_rlast_i,
    input logic m_axi_rvalid_i,
    output logic m_axi_rready_o,

    // msi side port
    output logic [PORT_W-1:0] msi_awid_o,
    output logic [AXI_ADDR_W-1:0] msi_awaddr_o,
    output logic [7:0] msi_awlen_o,
    output logic [2:0] msi_awsize_o,
    output logic [1:0] msi_awburst_o,
    output logic [MSI_USER_W-1:0] msi_awuser_o,
    output logic msi_awvalid_o,
    input logic msi_awready_i,
    output logic [MSI_DATA_W-1:0] msi_wdata_o,
    output logic [MSI_DATA_W/8-1:0] msi_wstrb_o,
    output logic msi_wlast_o,
    output logic msi_wvalid_o,
    input logic msi_wready_i,
    input logic [PORT_W-1:0] msi_bid_i,
    input logic [1:0] msi_bresp_i,
    input logic msi_bvalid_i,
    output logic msi_bready_o,

    // apb4 registers
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [APB_ADDR_W-1:0] apb_paddr_i,
    input logic [APB_DATA_W-1:0] apb_pwdata_i,
    input logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    input logic [2:0] apb_pprot_i,
    output logic apb_pready_o,
    output logic [APB_DATA_W-1:0] apb_prdata_o,
    output logic apb_pslverr_o,

    // interrupts
    output logic [NUM_INTX-1:0] irq_intx_o,
    output logic [NUM_PORTS-1:0] irq_err_o,
    output logic [NUM_PORTS-1:0] irq_pme_o,
    output logic wake_o,

    // packet interface per port
    output logic [NUM_PORTS-1:0] phy_tx_valid_o,
    input logic [NUM_PORTS-1:0] phy_tx_ready_i,
    output logic [NUM_PORTS-1:0][LINK_DATA_W-1:0] phy_tx_data_o,
    output logic [NUM_PORTS-1:0] phy_tx_sop_o,
    output logic [NUM_PORTS-1:0] phy_tx_eop_o,
    output logic [NUM_PORTS-1:0] phy_tx_dllp_o,
    output logic [NUM_PORTS-1:0][LINK_DWS_W-1:0] phy_tx_last_dws_o,
    output logic [NUM_PORTS-1:0] phy_tx_nullify_o,
    input logic [NUM_PORTS-1:0] phy_rx_valid_i,
    input logic [NUM_PORTS-1:0][LINK_DATA_W-1:0] phy_rx_data_i,
    input logic [NUM_PORTS-1:0] phy_rx_sop_i,
    input logic [NUM_PORTS-1:0] phy_rx_eop_i,
    input logic [NUM_PORTS-1:0] phy_rx_dllp_i,
    input logic [NUM_PORTS-1:0][LINK_DWS_W-1:0] phy_rx_last_dws_i,
    input logic [NUM_PORTS-1:0] phy_rx_error_i,
    input logic [NUM_PORTS-1:0] phy_rx_nullify_i,
    input logic [NUM_PORTS-1:0] phy_link_up_i,
    input logic [NUM_PORTS-1:0][3:0] phy_link_state_i,
    input logic [NUM_PORTS-1:0][2:0] phy_link_speed_i,
    input logic [NUM_PORTS-1:0][2:0] phy_link_width_i,
    output logic [NUM_PORTS-1:0] phy_link_disable_o,
    output logic [NUM_PORTS-1:0] phy_retrain_o,
    input logic [NUM_PORTS-1:0] phy_retrain_ack_i,
    output logic [NUM_PORTS-1:0][1:0] phy_pm_req_o,
    input logic [NUM_PORTS-1:0] phy_pm_ack_i,
    input logic [NUM_PORTS-1:0] clkreq_n_i,
    output logic [NUM_PORTS-1:0] clkreq_n_oe_o,
    output logic [NUM_PORTS-1:0] perst_n_o,
    input logic [NUM_PORTS-1:0] wake_n_i
);

  // reset synchronizers, one per domain and one per cross-domain view
  logic host_rst_n;
  logic link_rst_n;
  logic aon_rst_n;
  logic link_rst_seen_host_n;
  logic aon_rst_seen_host_n;
  logic host_rst_seen_link_n;

  onx_reset_sync u_host_reset (
      .clk_i(aclk_i),
      .rst_ni(aresetn_i),
      .test_mode_i(test_mode_i),
      .rst_no(host_rst_n)
  );

  onx_reset_sync u_link_reset (
      .clk_i(link_clk_i),
      .rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no(link_rst_n)
  );

  onx_reset_sync u_aon_reset (
      .clk_i(aon_clk_i),
      .rst_ni(aon_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no(aon_rst_n)
  );

  onx_reset_sync u_link_reset_seen_host (
      .clk_i(aclk_i),
      .rst_ni(link_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no(link_rst_seen_host_n)
  );

  onx_reset_sync u_aon_reset_seen_host (
      .clk_i(aclk_i),
      .rst_ni(aon_rst_ni),
      .test_mode_i(test_mode_i),
      .rst_no(aon_rst_seen_host_n)
  );

  onx_reset_sync u_host_reset_seen_link (
      .clk_i(link_clk_i),
      .rst_ni(aresetn_i),
      .test_mode_i(test_mode_i),
      .rst_no(host_rst_seen_link_n)
  );

  // register block
  host_cfg_t host_cfg;
  port_host_cfg_t [NUM_PORTS-1:0] port_host_cfg;
  port_link_cfg_t [NUM_PORTS-1:0] port_link_cfg;
  port_aon_cfg_t [NUM_PORTS-1:0] port_aon_cfg;
  logic [NUM_PORTS-1:0] wake_enable;
  logic [NUM_PORTS-1:0] pme_l23_enable;
  logic [NUM_PORTS-1:0][7:0] pme_to_limit;
  logic [NUM_PORTS-1:0] pme_to_expired;
  logic [NUM_PORTS-1:0][CONTAIN_REASONS-1:0] contain_status;
  logic [NUM_PORTS-1:0][CONTAIN_REASONS-1:0] contain_clear;
  logic [NUM_PORTS-1:0] contain_trigger;
  logic [NUM_PORTS-1:0] contain_nonfatal_en;
  logic [NUM_PORTS-1:0] contain_fatal_msg_en;
  logic [NUM_PORTS-1:0] retrain;
  logic [NUM_PORTS-1:0] pme_turn_off;
  logic [NUM_PORTS-1:0] l12_residency_clear;
  port_status_t [NUM_PORTS-1:0] port_status;
  port_event_t [NUM_PORTS-1:0] port_event;
  logic [NUM_PORTS-1:0][NUM_INTX-1:0] intx_wires;
  logic [NUM_PORTS-1:0][31:0] l12_residency;
  logic rootcfg_req_valid;
  logic rootcfg_req_ready;
  rootcfg_req_t rootcfg_req;
  logic rootcfg_rsp_valid;
  logic rootcfg_rsp_ready;
  rootcfg_rsp_t rootcfg_rsp;

  onx_regs #(
      .NUM_PORTS(NUM_PORTS),
      .NUM_TAGS(NUM_TAGS),
      .REPLAY_BYTES(REPLAY_BYTES),
      .MAX_PAYLOAD_BYTES(MAX_PAYLOAD_BYTES),
      .VENDOR_ID(VENDOR_ID),
      .DEVICE_ID(DEVICE_ID),
      .REVISION_ID(REVISION_ID),
      .CLASS_CODE(CLASS_CODE)
  ) u_regs (
      .aclk_i(aclk_i),
      .aresetn_i(host_rst_n),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_pstrb_i(apb_pstrb_i),
      .apb_pprot_i(apb_pprot_i),
      .apb_pready_o(apb_pready_o),
      .apb_prdata_o(apb_prdata_o),
      .apb_pslverr_o(apb_pslverr_o),
      .rootcfg_req_valid_i(rootcfg_req_valid),
      .rootcfg_req_ready_o(rootcfg_req_ready),
      .rootcfg_req_i(rootcfg_req),
      .rootcfg_rsp_valid_o(rootcfg_rsp_valid),
      .rootcfg_rsp_ready_i(rootcfg_rsp_ready),
      .rootcfg_rsp_o(rootcfg_rsp),
      .host_cfg_o(host_cfg),
      .port_host_cfg_o(port_host_cfg),
      .port_link_cfg_o(port_link_cfg),
      .port_aon_cfg_o(port_aon_cfg),
      .wake_enable_o(wake_enable),
      .pme_l23_enable_o(pme_l23_enable),
      .pme_to_limit_o(pme_to_limit),
      .contain_status_i(contain_status),
      .contain_clear_o(contain_clear),
      .contain_trigger_o(contain_trigger),
      .contain_nonfatal_en_o(contain_nonfatal_en),
      .contain_fatal_msg_en_o(contain_fatal_msg_en),
      .retrain_o(retrain),
      .pme_turn_off_o(pme_turn_off),
      .l12_residency_clear_o(l12_residency_clear),
      .port_status_i(port_status),
      .port_event_i(port_event),
      .pme_to_expired_i(pme_to_expired),
      .intx_wires_i(intx_wires),
      .l12_residency_i(l12_residency),
      .irq_err_o(irq_err_o),
      .irq_pme_o(irq_pme_o)
  );

  // outbound axi slave
  port_host_cfg_t port_host_cfg_array[NUM_PORTS];
  logic port_ready[NUM_PORTS];
  logic port_contained[NUM_PORTS];
  logic port_refuse[NUM_PORTS];
  logic port_ib_discard[NUM_PORTS];
  logic ob_restart[NUM_PORTS];
  logic ob_p_data_valid[NUM_PORTS];
  logic ob_p_data_ready[NUM_PORTS];
  ob_word_t ob_p_data[NUM_PORTS];
  logic ob_p_hdr_valid[NUM_PORTS];
  logic ob_p_hdr_ready[NUM_PORTS];
  ob_burst_t ob_p_hdr[NUM_PORTS];
  logic [7:0] ob_p_words_free[NUM_PORTS];
  logic [5:0] ob_p_hdrs_free[NUM_PORTS];
  logic tag_req_valid[NUM_PORTS];
  logic tag_req_ready[NUM_PORTS];
  tag_req_t tag_req[NUM_PORTS];
  logic tag_r_valid[NUM_PORTS];
  logic tag_r_ready[NUM_PORTS];
  axi_r_t tag_r[NUM_PORTS];
  logic tag_b_valid[NUM_PORTS];
  logic tag_b_ready[NUM_PORTS];
  axi_b_t tag_b[NUM_PORTS];

  onx_axi_slv #(
      .NUM_PORTS(NUM_PORTS)
  ) u_axi_slv (
      .aclk_i(aclk_i),
      .aresetn_i(host_rst_n),
      .test_mode_i(test_mode_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_awid_i(s_axi_awid_i),
      .s_axi_awaddr_i(s_axi_awaddr_i),
      .s_axi_awlen_i(s_axi_awlen_i),
      .s_axi_awsize_i(s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awlock_i(s_axi_awlock_i),
      .s_axi_awcache_i(s_axi_awcache_i),
      .s_axi_awprot_i(s_axi_awprot_i),
      .s_axi_awqos_i(s_axi_awqos_i),
      .s_axi_wvalid_i(s_axi_wvalid_i),
      .s_axi_wready_o(s_axi_wready_o),
      .s_axi_wdata_i(s_axi_wdata_i),
      .s_axi_wstrb_i(s_axi_wstrb_i),
      .s_axi_wlast_i(s_axi_wlast_i),
      .s_axi_bvalid_o(s_axi_bvalid_o),
      .s_axi_bready_i(s_axi_bready_i),
      .s_axi_bid_o(s_axi_bid_o),
      .s_axi_bresp_o(s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_arid_i(s_axi_arid_i),
      .s_axi_araddr_i(s_axi_araddr_i),
      .s_axi_arlen_i(s_axi_arlen_i),
      .s_axi_arsize_i(s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arlock_i(s_axi_arlock_i),
      .s_axi_arcache_i(s_axi_arcache_i),
      .s_axi_arprot_i(s_axi_arprot_i),
      .s_axi_arqos_i(s_axi_arqos_i),
      .s_axi_rvalid_o(s_axi_rvalid_o),
      .s_axi_rready_i(s_axi_rready_i),
      .s_axi_rid_o(s_axi_rid_o),
      .s_axi_rdata_o(s_axi_rdata_o),
      .s_axi_rresp_o(s_axi_rresp_o),
      .s_axi_rlast_o(s_axi_rlast_o),
      .host_cfg_i(host_cfg),
      .port_cfg_i(port_host_cfg_array),
      .port_ready_i(port_ready),
      .refuse_i(port_refuse),
      .ob_restart_i(ob_restart),
      .ob_p_data_valid_o(ob_p_data_valid),
      .ob_p_data_ready_i(ob_p_data_ready),
      .ob_p_data_o(ob_p_data),
      .ob_p_hdr_valid_o(ob_p_hdr_valid),
      .ob_p_hdr_ready_i(ob_p_hdr_ready),
      .ob_p_hdr_o(ob_p_hdr),
      .ob_p_words_free_i(ob_p_words_free),
      .ob_p_hdrs_free_i(ob_p_hdrs_free),
      .tag_req_valid_o(tag_req_valid),
      .tag_req_ready_i(tag_req_ready),
      .tag_req_o(tag_req),
      .tag_r_valid_i(tag_r_valid),
      .tag_r_ready_o(tag_r_ready),
      .tag_r_i(tag_r),
      .tag_b_valid_i(tag_b_valid),
      .tag_b_ready_o(tag_b_ready),
      .tag_b_i(tag_b),
      .rootcfg_req_valid_o(rootcfg_req_valid),
      .rootcfg_req_ready_i(rootcfg_req_ready),
      .rootcfg_req_write_o(rootcfg_req.write),
      .rootcfg_req_device_o(rootcfg_req.device),
      .rootcfg_req_func_o(rootcfg_req.func),
      .rootcfg_req_dword_o(rootcfg_req.reg_num),
      .rootcfg_req_be_o(rootcfg_req.be),
      .rootcfg_req_wdata_o(rootcfg_req.wdata),
      .rootcfg_req_id_o(rootcfg_req.axi_id),
      .rootcfg_rsp_valid_i(rootcfg_rsp_valid),
      .rootcfg_rsp_ready_o(rootcfg_rsp_ready),
      .rootcfg_rsp_rdata_i(rootcfg_rsp.rdata),
      .rootcfg_rsp_resp_i(rootcfg_rsp.resp)
  );

  // root ports
  logic [NUM_PORTS-1:0] port_wake;
  logic [NUM_PORTS-1:0] port_clock_en;

  // Shared host units behind one clock gate: the axi master, the completion builder, the msi and
  // interrupt logic and the request slices. It closes once every port clock has closed and these
  // units hold nothing.
  logic shared_gate;
  logic shared_idle;
  logic axi_mst_idle;
  logic cpl_idle;
  logic msg_idle;
  logic aclk_shared;

  onx_pm_hold u_shared_hold (
      .clk_i(aclk_i),
      .rst_ni(host_rst_n),
      .busy_i((|port_clock_en) || !shared_idle),
      .open_o(shared_gate)
  );

  onx_clk_gate u_gate_host_shared (
      .clk_i(aclk_i),
      .en_i(shared_gate),
      .test_en_i(test_mode_i),
      .clk_o(aclk_shared)
  );

  // inbound path, one entry per port
  logic [NUM_PORTS-1:0] dma_flush;
  logic [NUM_PORTS-1:0] dma_strict;
  size_code_e [NUM_PORTS-1:0] dma_mps;
  logic [NUM_PORTS-1:0] dma_ido_cpl;
  logic [NUM_PORTS-1:0][15:0] dma_root_port_id;
  logic [NUM_PORTS-1:0] port_wr_req_valid;
  logic [NUM_PORTS-1:0] port_wr_req_ready;
  ib_wr_t [NUM_PORTS-1:0] port_wr_req;
  logic [NUM_PORTS-1:0] wr_req_valid;
  logic [NUM_PORTS-1:0] wr_req_ready;
  ib_wr_t [NUM_PORTS-1:0] wr_req;
  logic [NUM_PORTS-1:0] wr_data_valid;
  logic [NUM_PORTS-1:0] wr_data_ready;
  host_beat_t [NUM_PORTS-1:0] wr_data;
  logic [NUM_PORTS-1:0] wr_abort;
  logic [NUM_PORTS-1:0] wr_done;
  logic [NUM_PORTS-1:0] wr_err;
  logic [NUM_PORTS-1:0] port_rd_req_valid;
  logic [NUM_PORTS-1:0] port_rd_req_ready;
  ib_rd_t [NUM_PORTS-1:0] port_rd_req;
  logic [NUM_PORTS-1:0] rd_req_valid;
  logic [NUM_PORTS-1:0] rd_req_ready;
  ib_rd_t [NUM_PORTS-1:0] rd_req;
  logic [NUM_PORTS-1:0] ur_req_valid;
  logic [NUM_PORTS-1:0] ur_req_ready;
  ib_rd_t [NUM_PORTS-1:0] ur_req;
  logic [NUM_PORTS-1:0] ob_cpl_hdr_valid;
  logic [NUM_PORTS-1:0] ob_cpl_hdr_ready;
  tlp_desc_t [NUM_PORTS-1:0] ob_cpl_hdr;
  logic [NUM_PORTS-1:0] ob_cpl_data_valid;
  logic [NUM_PORTS-1:0] ob_cpl_data_ready;
  host_beat_t [NUM_PORTS-1:0] ob_cpl_data;
  logic [NUM_PORTS-1:0] msi_valid;
  logic [NUM_PORTS-1:0] msi_ready;
  ib_msi_t [NUM_PORTS-1:0] msi;
  logic [NUM_PORTS-1:0] msi_done;
  logic [NUM_PORTS-1:0] msi_err;
  logic [NUM_PORTS-1:0] intx_valid;
  logic [NUM_PORTS-1:0] intx_assert;
  logic [NUM_PORTS-1:0][1:0] intx_pin;
  logic [NUM_PORTS-1:0] intx_clear;
  logic [NUM_PORTS-1:0] pme_valid;
  logic [NUM_PORTS-1:0][15:0] pme_requester_id;
  logic [NUM_PORTS-1:0] pme_to_ack;
  logic [NUM_PORTS-1:0] pm_pme;
  logic [NUM_PORTS-1:0][15:0] pm_pme_requester_id;
  logic [NUM_PORTS-1:0] pm_to_ack;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    assign port_host_cfg_array[port] = port_host_cfg[port];
    assign dma_flush[port] = port_contained[port] || port_ib_discard[port];
    assign dma_strict[port] = port_host_cfg[port].strict_write;
    assign dma_mps[port] = port_host_cfg[port].mps;
    assign dma_ido_cpl[port] = port_host_cfg[port].ido_cpl;
    assign dma_root_port_id[port] = port_link_cfg[port].root_port_id;

    onx_port #(
        .NUM_TAGS(NUM_TAGS),
        .REPLAY_BYTES(REPLAY_BYTES)
    ) u_port (
        .aclk_i(aclk_i),
        .aresetn_i(host_rst_n),
        .link_clk_i(link_clk_i),
        .link_rst_ni(link_rst_n),
        .aon_clk_i(aon_clk_i),
        .aon_rst_ni(aon_rst_n),
        .test_mode_i(test_mode_i),
        .link_rst_seen_host_ni(link_rst_seen_host_n),
        .aon_rst_seen_host_ni(aon_rst_seen_host_n),
        .host_rst_seen_link_ni(host_rst_seen_link_n),
        .host_cfg_i(host_cfg),
        .port_host_cfg_i(port_host_cfg[port]),
        .port_link_cfg_i(port_link_cfg[port]),
        .port_aon_cfg_i(port_aon_cfg[port]),
        .wake_enable_i(wake_enable[port]),
        .pme_l23_enable_i(pme_l23_enable[port]),
        .pme_to_limit_i(pme_to_limit[port]),
        .contain_clear_i(contain_clear[port]),
        .contain_trigger_i(contain_trigger[port]),
        .contain_nonfatal_en_i(contain_nonfatal_en[port]),
        .contain_fatal_msg_en_i(contain_fatal_msg_en[port]),
        .retrain_i(retrain[port]),
        .pme_turn_off_i(pme_turn_off[port]),
        .l12_residency_clear_i(l12_residency_clear[port]),
        .contain_status_o(contain_status[port]),
        .contained_o(port_contained[port]),
        .ib_discard_o(port_ib_discard[port]),
        .ob_restart_o(ob_restart[port]),
        .port_ready_o(port_ready[port]),
        .refuse_o(port_refuse[port]),
        .port_status_o(port_status[port]),
        .port_event_o(port_event[port]),
        .pme_to_expired_o(pme_to_expired[port]),
        .l12_residency_o(l12_residency[port]),
        .port_clock_en_o(port_clock_en[port]),
        .ob_p_data_valid_i(ob_p_data_valid[port]),
        .ob_p_data_ready_o(ob_p_data_ready[port]),
        .ob_p_data_i(ob_p_data[port]),
        .ob_p_hdr_valid_i(ob_p_hdr_valid[port]),
        .ob_p_hdr_ready_o(ob_p_hdr_ready[port]),
        .ob_p_hdr_i(ob_p_hdr[port]),
        .ob_p_words_free_o(ob_p_words_free[port]),
        .ob_p_hdrs_free_o(ob_p_hdrs_free[port]),
        .tag_req_valid_i(tag_req_valid[port]),
        .tag_req_ready_o(tag_req_ready[port]),
        .tag_req_i(tag_req[port]),
        .tag_r_valid_o(tag_r_valid[port]),
        .tag_r_ready_i(tag_r_ready[port]),
        .tag_r_o(tag_r[port]),
        .tag_b_valid_o(tag_b_valid[port]),
        .tag_b_ready_i(tag_b_ready[port]),
        .tag_b_o(tag_b[port]),
        .wr_req_valid_o(port_wr_req_valid[port]),
        .wr_req_ready_i(port_wr_req_ready[port]),
        .wr_req_o(port_wr_req[port]),
        .wr_data_valid_o(wr_data_valid[port]),
        .wr_data_ready_i(wr_data_ready[port]),
        .wr_data_o(wr_data[port]),
        .wr_abort_o(wr_abort[port]),
        .wr_done_i(wr_done[port]),
        .wr_err_i(wr_err[port]),
        .rd_req_valid_o(port_rd_req_valid[port]),
        .rd_req_ready_i(port_rd_req_ready[port]),
        .rd_req_o(port_rd_req[port]),
        .ur_req_valid_o(ur_req_valid[port]),
        .ur_req_ready_i(ur_req_ready[port]),
        .ur_req_o(ur_req[port]),
        .ob_cpl_hdr_valid_i(ob_cpl_hdr_valid[port]),
        .ob_cpl_hdr_ready_o(ob_cpl_hdr_ready[port]),
        .ob_cpl_hdr_i(ob_cpl_hdr[port]),
        .ob_cpl_data_valid_i(ob_cpl_data_valid[port]),
        .ob_cpl_data_ready_o(ob_cpl_data_ready[port]),
        .ob_cpl_data_i(ob_cpl_data[port]),
        .msi_valid_o(msi_valid[port]),
        .msi_ready_i(msi_ready[port]),
        .msi_o(msi[port]),
        .msi_done_i(msi_done[port]),
        .msi_err_i(msi_err[port]),
        .intx_valid_o(intx_valid[port]),
        .intx_assert_o(intx_assert[port]),
        .intx_pin_o(intx_pin[port]),
        .intx_clear_o(intx_clear[port]),
        .pme_valid_o(pme_valid[port]),
        .pme_requester_id_o(pme_requester_id[port]),
        .pme_to_ack_o(pme_to_ack[port]),
        .pm_pme_i(pm_pme[port]),
        .pm_pme_requester_id_i(pm_pme_requester_id[port]),
        .pme_to_ack_i(pm_to_ack[port]),
        .phy_tx_valid_o(phy_tx_valid_o[port]),
        .phy_tx_ready_i(phy_tx_ready_i[port]),
        .phy_tx_data_o(phy_tx_data_o[port]),
        .phy_tx_sop_o(phy_tx_sop_o[port]),
        .phy_tx_eop_o(phy_tx_eop_o[port]),
        .phy_tx_dllp_o(phy_tx_dllp_o[port]),
        .phy_tx_last_dws_o(phy_tx_last_dws_o[port]),
        .phy_tx_nullify_o(phy_tx_nullify_o[port]),
        .phy_rx_valid_i(phy_rx_valid_i[port]),
        .phy_rx_data_i(phy_rx_data_i[port]),
        .phy_rx_sop_i(phy_rx_sop_i[port]),
        .phy_rx_eop_i(phy_rx_eop_i[port]),
        .phy_rx_dllp_i(phy_rx_dllp_i[port]),
        .phy_rx_last_dws_i(phy_rx_last_dws_i[port]),
        .phy_rx_error_i(phy_rx_error_i[port]),
        .phy_rx_nullify_i(phy_rx_nullify_i[port]),
        .phy_link_up_i(phy_link_up_i[port]),
        .phy_link_state_i(phy_link_state_i[port]),
        .phy_link_speed_i(phy_link_speed_i[port]),
        .phy_link_width_i(phy_link_width_i[port]),
        .phy_link_disable_o(phy_link_disable_o[port]),
        .phy_retrain_o(phy_retrain_o[port]),
        .phy_retrain_ack_i(phy_retrain_ack_i[port]),
        .phy_pm_req_o(phy_pm_req_o[port]),
        .phy_pm_ack_i(phy_pm_ack_i[port]),
        .clkreq_n_i(clkreq_n_i[port]),
        .clkreq_n_oe_o(clkreq_n_oe_o[port]),
        .perst_n_o(perst_n_o[port]),
        .wake_n_i(wake_n_i[port]),
        .wake_o(port_wake[port])
    );

    // Requests to the axi master pass a register slice, because its ready comes from the
    // arbiter between ports.
    onx_skid #(
        .WIDTH($bits(ib_wr_t))
    ) u_wr_req_slice (
        .clk_i(aclk_shared),
        .rst_ni(host_rst_n),
        .in_valid_i(port_wr_req_valid[port]),
        .in_ready_o(port_wr_req_ready[port]),
        .in_data_i(port_wr_req[port]),
        .out_valid_o(wr_req_valid[port]),
        .out_ready_i(wr_req_ready[port]),
        .out_data_o(wr_req[port])
    );

    onx_skid #(
        .WIDTH($bits(ib_rd_t))
    ) u_rd_req_slice (
        .clk_i(aclk_shared),
        .rst_ni(host_rst_n),
        .in_valid_i(port_rd_req_valid[port]),
        .in_ready_o(port_rd_req_ready[port]),
        .in_data_i(port_rd_req[port]),
        .out_valid_o(rd_req_valid[port]),
        .out_ready_i(rd_req_ready[port]),
        .out_data_o(rd_req[port])
    );
  end

  assign wake_o = |port_wake;

  // inbound axi master
  localparam int unsigned DMA_SLOT_W = $clog2(onx_dma_pkg::DMA_SLOTS / NUM_PORTS);

  logic rd_burst_valid;
  onx_dma_pkg::dma_rd_burst_t rd_burst;
  logic rd_beat_valid;
  onx_dma_pkg::dma_rd_beat_t rd_beat;
  logic [NUM_PORTS-1:0] rd_free_valid;
  logic [NUM_PORTS-1:0][DMA_SLOT_W-1:0] rd_free_slot;

  onx_axi_mst #(
      .NUM_PORTS(NUM_PORTS)
  ) u_axi_mst (
      .aclk_i(aclk_shared),
      .aresetn_i(host_rst_n),
      .test_mode_i(test_mode_i),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i(wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i(wr_data),
      .wr_abort_i(wr_abort),
      .wr_done_o(wr_done),
      .wr_err_o(wr_err),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i(rd_req),
      .port_strict_i(dma_strict),
      .port_flush_i(dma_flush),
      .rd_burst_valid_o(rd_burst_valid),
      .rd_burst_o(rd_burst),
      .rd_beat_valid_o(rd_beat_valid),
      .rd_beat_o(rd_beat),
      .rd_free_valid_i(rd_free_valid),
      .rd_free_slot_i(rd_free_slot),
      .m_axi_awid_o(m_axi_awid_o),
      .m_axi_awaddr_o(m_axi_awaddr_o),
      .m_axi_awlen_o(m_axi_awlen_o),
      .m_axi_awsize_o(m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_awlock_o(m_axi_awlock_o),
      .m_axi_awcache_o(m_axi_awcache_o),
      .m_axi_awprot_o(m_axi_awprot_o),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_wdata_o(m_axi_wdata_o),
      .m_axi_wstrb_o(m_axi_wstrb_o),
      .m_axi_wlast_o(m_axi_wlast_o),
      .m_axi_wvalid_o(m_axi_wvalid_o),
      .m_axi_wready_i(m_axi_wready_i),
      .m_axi_bid_i(m_axi_bid_i),
      .m_axi_bresp_i(m_axi_bresp_i),
      .m_axi_bvalid_i(m_axi_bvalid_i),
      .m_axi_bready_o(m_axi_bready_o),
      .m_axi_arid_o(m_axi_arid_o),
      .m_axi_araddr_o(m_axi_araddr_o),
      .m_axi_arlen_o(m_axi_arlen_o),
      .m_axi_arsize_o(m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_arlock_o(m_axi_arlock_o),
      .m_axi_arcache_o(m_axi_arcache_o),
      .m_axi_arprot_o(m_axi_arprot_o),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_rid_i(m_axi_rid_i),
      .m_axi_rdata_i(m_axi_rdata_i),
      .m_axi_rresp_i(m_axi_rresp_i),
      .m_axi_rlast_i(m_axi_rlast_i),
      .m_axi_rvalid_i(m_axi_rvalid_i),
      .m_axi_rready_o(m_axi_rready_o),
      .idle_o(axi_mst_idle)
  );

  // completion builder
  onx_cpl #(
      .NUM_PORTS(NUM_PORTS),
      .MAX_PAYLOAD_BYTES(MAX_PAYLOAD_BYTES)
  ) u_cpl (
      .aclk_i(aclk_shared),
      .aresetn_i(host_rst_n),
      .test_mode_i(test_mode_i),
      .rd_burst_valid_i(rd_burst_valid),
      .rd_burst_i(rd_burst),
      .rd_beat_valid_i(rd_beat_valid),
      .rd_beat_i(rd_beat),
      .rd_free_valid_o(rd_free_valid),
      .rd_free_slot_o(rd_free_slot),
      .ur_req_valid_i(ur_req_valid),
      .ur_req_ready_o(ur_req_ready),
      .ur_req_i(ur_req),
      .port_mps_i(dma_mps),
      .root_port_id_i(dma_root_port_id),
      .port_ido_cpl_i(dma_ido_cpl),
      .port_flush_i(dma_flush),
      .ob_cpl_hdr_valid_o(ob_cpl_hdr_valid),
      .ob_cpl_hdr_ready_i(ob_cpl_hdr_ready),
      .ob_cpl_hdr_o(ob_cpl_hdr),
      .ob_cpl_data_valid_o(ob_cpl_data_valid),
      .ob_cpl_data_ready_i(ob_cpl_data_ready),
      .ob_cpl_data_o(ob_cpl_data),
      .idle_o(cpl_idle)
  );

  // msi side port, virtual wires and pme messages
  onx_msg #(
      .NUM_PORTS(NUM_PORTS)
  ) u_msg (
      .aclk_i(aclk_shared),
      .aresetn_i(host_rst_n),
      .msi_valid_i(msi_valid),
      .msi_ready_o(msi_ready),
      .msi_i(msi),
      .msi_done_o(msi_done),
      .msi_err_o(msi_err),
      .intx_valid_i(intx_valid),
      .intx_assert_i(intx_assert),
      .intx_pin_i(intx_pin),
      .intx_clear_i(intx_clear),
      .pme_valid_i(pme_valid),
      .pme_requester_id_i(pme_requester_id),
      .pme_to_ack_i(pme_to_ack),
      .msi_awid_o(msi_awid_o),
      .msi_awaddr_o(msi_awaddr_o),
      .msi_awlen_o(msi_awlen_o),
      .msi_awsize_o(msi_awsize_o),
      .msi_awburst_o(msi_awburst_o),
      .msi_awuser_o(msi_awuser_o),
      .msi_awvalid_o(msi_awvalid_o),
      .msi_awready_i(msi_awready_i),
      .msi_wdata_o(msi_wdata_o),
      .msi_wstrb_o(msi_wstrb_o),
      .msi_wlast_o(msi_wlast_o),
      .msi_wvalid_o(msi_wvalid_o),
      .msi_wready_i(msi_wready_i),
      .msi_bid_i(msi_bid_i),
      .msi_bresp_i(msi_bresp_i),
      .msi_bvalid_i(msi_bvalid_i),
      .msi_bready_o(msi_bready_o),
      .intx_wires_o(intx_wires),
      .irq_intx_o(irq_intx_o),
      .pm_pme_o(pm_pme),
      .pm_pme_requester_id_o(pm_pme_requester_id),
      .pme_to_ack_o(pm_to_ack),
      .idle_o(msg_idle)
  );

  assign shared_idle = axi_mst_idle && cpl_idle && msg_idle && wr_req_valid == '0 &&
                       rd_req_valid == '0;

  logic unused_inputs;

  assign unused_inputs = ^{rootcfg_rsp.axi_id};

  `ONX_ASSERT(apb_held_in_reset_a, aclk_i, aresetn_i, !host_rst_n |-> !apb_pready_o)
  `ONX_ASSERT(shared_clock_requests_a, aclk_i, host_rst_n,
              |{port_wr_req_valid, port_rd_req_valid, wr_data_valid, ur_req_valid, msi_valid,
                intx_valid, pme_valid, pme_to_ack} |-> shared_gate)
  `ONX_ASSERT(shared_clock_pulses_a, aclk_i, host_rst_n,
              |{wr_done, wr_err, msi_done, msi_err, pm_pme, pm_to_ack} |-> shared_gate)
  `ONX_ASSERT(shared_clock_memory_a, aclk_i, host_rst_n,
              m_axi_bvalid_i || m_axi_rvalid_i || msi_bvalid_i |-> shared_gate)

endmodule
