module onx_formal_contain
  import onx_pkg::*;
#(
    parameter int unsigned BOUND = 24,
    parameter int unsigned MAX_READS = 2,
    parameter int unsigned MAX_WRITES = 2,
    parameter int unsigned QUEUE_WORDS = 3,
    parameter int unsigned QUEUE_HDRS = 2
) (
    input logic         clk_i,
    input logic         rst_ni,
    input logic [255:0] stim_i
);

  localparam int unsigned NUM_PORTS = 1;
  localparam int unsigned COUNT_W = 4;
  localparam int unsigned SINCE_W = $clog2(BOUND + 1);
  localparam logic [AXI_ADDR_W-1:0] UNMAPPED = AXI_ADDR_W'(48'h1000_0000);

  // One window maps the first 4 KB to port 0, ECAM is off, and the configuration is held. The
  // manager issues single-beat 32-byte reads and one- or two-beat 32-byte writes with two IDs, to the
  // port or to an unmapped address, keeps at most MAX_READS reads and MAX_WRITES writes open, holds
  // every valid until ready, supplies W beats in AW order without a gap once the trigger has come,
  // accepts every response, and issues nothing new while the port is contained.
  host_cfg_t host_cfg;
  port_host_cfg_t port_cfg[NUM_PORTS];

  always_comb begin
    host_cfg = '0;
    host_cfg.window[0].enable = 1'b1;
    host_cfg.window[0].size_log2 = 6'd12;
    port_cfg[0] = '0;
    port_cfg[0].mrrs = SIZE_512;
    port_cfg[0].mps = SIZE_256;
  end

  // containment trigger at a free time. Software may clear it once the bound has passed.
  logic contain_q, trigger, release_contain;
  logic [SINCE_W-1:0] since_q;

  assign trigger = !contain_q && stim_i[0] && stim_i[1] && stim_i[2] && stim_i[17] && stim_i[18] &&
      stim_i[19] && stim_i[20] && stim_i[21];
  assign release_contain = contain_q && (32'(since_q) == BOUND) && stim_i[22] && stim_i[23];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      contain_q <= 1'b0;
      since_q   <= '0;
    end else if (release_contain) begin
      contain_q <= 1'b0;
      since_q   <= '0;
    end else begin
      if (trigger) begin
        contain_q <= 1'b1;
      end
      if (contain_q && since_q != SINCE_W'(BOUND)) begin
        since_q <= since_q + SINCE_W'(1);
      end
    end
  end

  // the port is never ready while contained
  logic port_ready[NUM_PORTS];
  logic contain[NUM_PORTS];
  logic ob_restart[NUM_PORTS];

  assign port_ready[0] = !contain_q && stim_i[3];
  assign contain[0]    = contain_q;
  assign ob_restart[0] = 1'b0;

  // manager requests, held until taken
  logic ar_valid_q, ar_ready, aw_valid_q, aw_ready;
  logic [S_AXI_ID_W-1:0] ar_id_q, aw_id_q;
  logic [AXI_ADDR_W-1:0] ar_addr_q, aw_addr_q;
  logic [7:0] aw_len_q;
  logic ar_take, aw_take;
  logic [COUNT_W-1:0] reads_open, writes_open;

  assign ar_take = ar_valid_q && ar_ready;
  assign aw_take = aw_valid_q && aw_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      ar_id_q    <= '0;
      ar_addr_q  <= '0;
      aw_valid_q <= 1'b0;
      aw_id_q    <= '0;
      aw_addr_q  <= '0;
      aw_len_q   <= '0;
    end else begin
      if (!ar_valid_q || ar_take) begin
        ar_valid_q <= !contain_q && !trigger && stim_i[4] &&
            (32'(reads_open) + 32'(ar_take) < MAX_READS);
        ar_id_q    <= S_AXI_ID_W'(stim_i[5]);
        ar_addr_q  <= stim_i[6] ? UNMAPPED : AXI_ADDR_W'({stim_i[7+:2], 5'b0});
      end
      if (!aw_valid_q || aw_take) begin
        aw_valid_q <= !contain_q && !trigger && stim_i[9] &&
            (32'(writes_open) + 32'(aw_take) < MAX_WRITES);
        aw_id_q    <= S_AXI_ID_W'(stim_i[10]);
        aw_addr_q  <= stim_i[11] ? UNMAPPED : AXI_ADDR_W'({stim_i[12+:2], 5'b0});
        aw_len_q   <= 8'(stim_i[14]);
      end
    end
  end

  // W beats follow the AWs taken, in order; a short list of burst lengths is enough because at most
  // MAX_WRITES writes are open
  logic [MAX_WRITES-1:0] w_len_q;
  logic [COUNT_W-1:0] w_bursts_q;
  logic w_second_q, w_hold_q;
  logic w_valid, w_ready, w_last, w_take;

  assign w_valid = (w_bursts_q != '0) && (contain_q || w_hold_q || stim_i[15]);
  assign w_last  = !w_len_q[0] || w_second_q;
  assign w_take  = w_valid && w_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_len_q    <= '0;
      w_bursts_q <= '0;
      w_second_q <= 1'b0;
      w_hold_q   <= 1'b0;
    end else begin
      w_hold_q <= w_valid && !w_ready;
      if (w_take && w_last) begin
        w_len_q    <= w_len_q >> 1;
        w_second_q <= 1'b0;
      end else if (w_take) begin
        w_second_q <= 1'b1;
      end
      if (aw_take) begin
        if (w_take && w_last) begin
          w_len_q[32'(w_bursts_q)-1] <= aw_len_q[0];
        end else begin
          w_len_q[32'(w_bursts_q)] <= aw_len_q[0];
        end
      end
      w_bursts_q <= w_bursts_q + COUNT_W'(aw_take) - COUNT_W'(w_take && w_last);
    end
  end

  // the port's outbound posted queue takes words and headers while it has room and never drains,
  // because the link never answers, and it is discarded while the port is contained
  logic ob_data_valid[NUM_PORTS], ob_data_ready[NUM_PORTS];
  logic ob_hdr_valid[NUM_PORTS], ob_hdr_ready[NUM_PORTS];
  ob_word_t ob_data[NUM_PORTS];
  ob_burst_t ob_hdr[NUM_PORTS];
  logic [7:0] words_free[NUM_PORTS];
  logic [5:0] hdrs_free[NUM_PORTS];
  logic [COUNT_W-1:0] words_used_q, hdrs_used_q;

  assign words_free[0]    = 8'(QUEUE_WORDS - 32'(words_used_q));
  assign hdrs_free[0]     = 6'(QUEUE_HDRS - 32'(hdrs_used_q));
  assign ob_data_ready[0] = words_free[0] != '0;
  assign ob_hdr_ready[0]  = hdrs_free[0] != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      words_used_q <= '0;
      hdrs_used_q  <= '0;
    end else if (contain_q) begin
      words_used_q <= '0;
      hdrs_used_q  <= '0;
    end else begin
      words_used_q <= words_used_q + COUNT_W'(ob_data_valid[0] && ob_data_ready[0]);
      hdrs_used_q  <= hdrs_used_q + COUNT_W'(ob_hdr_valid[0] && ob_hdr_ready[0]);
    end
  end

  // The tag tracker answers nothing before the trigger, because the link never answers. From the
  // trigger on it takes every request and answers each with one error beat, in order, which is its
  // containment rule. Requests are single beats, so one beat closes each, and the manager's IDs are
  // 0 and 1, so one ID bit is kept.
  logic tag_req_valid[NUM_PORTS], tag_req_ready[NUM_PORTS];
  tag_req_t tag_req[NUM_PORTS];
  logic tag_r_valid[NUM_PORTS], tag_r_ready[NUM_PORTS];
  axi_r_t tag_r[NUM_PORTS];
  logic tag_b_valid[NUM_PORTS], tag_b_ready[NUM_PORTS];
  axi_b_t tag_b[NUM_PORTS];
  logic tag_ids_q[MAX_READS];
  logic [COUNT_W-1:0] tag_held_q;
  logic tag_take, tag_answer;

  assign tag_req_ready[0] = contain_q || stim_i[16];
  assign tag_take         = tag_req_valid[0] && tag_req_ready[0];
  assign tag_r_valid[0]   = contain_q && (tag_held_q != '0);
  assign tag_r[0]         = '{id: S_AXI_ID_W'(tag_ids_q[0]), data: '0, resp: AXI_SLVERR, last: 1'b1};
  assign tag_answer       = tag_r_valid[0] && tag_r_ready[0];
  assign tag_b_valid[0]   = 1'b0;
  assign tag_b[0]         = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_held_q <= '0;
      for (int i = 0; i < MAX_READS; i++) begin
        tag_ids_q[i] <= 1'b0;
      end
    end else begin
      if (tag_answer) begin
        for (int i = 0; i + 1 < MAX_READS; i++) begin
          tag_ids_q[i] <= tag_ids_q[i+1];
        end
      end
      if (tag_take) begin
        tag_ids_q[32'(tag_held_q)-32'(tag_answer)] <= tag_req[0].axi_id[0];
      end
      tag_held_q <= tag_held_q + COUNT_W'(tag_take) - COUNT_W'(tag_answer);
    end
  end

  logic r_valid, b_valid;
  logic [S_AXI_ID_W-1:0] r_id, b_id;
  logic r_last;
  logic [1:0] r_resp, b_resp;
  logic [HOST_DATA_W-1:0] r_data;
  logic unused_outputs;

  onx_axi_slv #(
      .NUM_PORTS(NUM_PORTS)
  ) u_axi_slv (
      .aclk_i              (clk_i),
      .test_mode_i         (1'b0),
      .aresetn_i           (rst_ni),
      .s_axi_awvalid_i     (aw_valid_q),
      .s_axi_awready_o     (aw_ready),
      .s_axi_awid_i        (aw_id_q),
      .s_axi_awaddr_i      (aw_addr_q),
      .s_axi_awlen_i       (aw_len_q),
      .s_axi_awsize_i      (3'd5),
      .s_axi_awburst_i     (2'b01),
      .s_axi_awlock_i      (1'b0),
      .s_axi_awcache_i     (4'd0),
      .s_axi_awprot_i      (3'd0),
      .s_axi_awqos_i       (4'd0),
      .s_axi_wvalid_i      (w_valid),
      .s_axi_wready_o      (w_ready),
      .s_axi_wdata_i       ('0),
      .s_axi_wstrb_i       ('1),
      .s_axi_wlast_i       (w_last),
      .s_axi_bvalid_o      (b_valid),
      .s_axi_bready_i      (1'b1),
      .s_axi_bid_o         (b_id),
      .s_axi_bresp_o       (b_resp),
      .s_axi_arvalid_i     (ar_valid_q),
      .s_axi_arready_o     (ar_ready),
      .s_axi_arid_i        (ar_id_q),
      .s_axi_araddr_i      (ar_addr_q),
      .s_axi_arlen_i       (8'd0),
      .s_axi_arsize_i      (3'd5),
      .s_axi_arburst_i     (2'b01),
      .s_axi_arlock_i      (1'b0),
      .s_axi_arcache_i     (4'd0),
      .s_axi_arprot_i      (3'd0),
      .s_axi_arqos_i       (4'd0),
      .s_axi_rvalid_o      (r_valid),
      .s_axi_rready_i      (1'b1),
      .s_axi_rid_o         (r_id),
      .s_axi_rdata_o       (r_data),
      .s_axi_rresp_o       (r_resp),
      .s_axi_rlast_o       (r_last),
      .host_cfg_i          (host_cfg),
      .port_cfg_i          (port_cfg),
      .port_ready_i        (port_ready),
      .refuse_i            (contain),
      .ob_restart_i        (ob_restart),
      .ob_p_data_valid_o   (ob_data_valid),
      .ob_p_data_ready_i   (ob_data_ready),
      .ob_p_data_o         (ob_data),
      .ob_p_hdr_valid_o    (ob_hdr_valid),
      .ob_p_hdr_ready_i    (ob_hdr_ready),
      .ob_p_hdr_o          (ob_hdr),
      .ob_p_words_free_i   (words_free),
      .ob_p_hdrs_free_i    (hdrs_free),
      .tag_req_valid_o     (tag_req_valid),
      .tag_req_ready_i     (tag_req_ready),
      .tag_req_o           (tag_req),
      .tag_r_valid_i       (tag_r_valid),
      .tag_r_ready_o       (tag_r_ready),
      .tag_r_i             (tag_r),
      .tag_b_valid_i       (tag_b_valid),
      .tag_b_ready_o       (tag_b_ready),
      .tag_b_i             (tag_b),
      .rootcfg_req_valid_o (),
      .rootcfg_req_ready_i (1'b0),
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

  // owed responses per ID, counted from the AXI handshakes
  logic [COUNT_W-1:0] reads_owed_q[2], writes_owed_q[2];
  logic r_take, b_take;
  logic r_unowed, b_unowed, r_open;

  assign r_take   = r_valid;
  assign b_take   = b_valid;
  assign r_unowed = r_take && (r_id > 1 || reads_owed_q[r_id[0]] == '0);
  assign b_unowed = b_take && (b_id > 1 || writes_owed_q[b_id[0]] == '0);
  // a read is one beat, so every R beat must close it
  assign r_open   = r_take && !r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < 2; i++) begin
        reads_owed_q[i]  <= '0;
        writes_owed_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < 2; i++) begin
        reads_owed_q[i] <= reads_owed_q[i] + COUNT_W'(ar_take && ar_id_q[0] == i[0]) -
            COUNT_W'(r_take && r_last && r_id[0] == i[0] && !r_unowed);
        writes_owed_q[i] <= writes_owed_q[i] + COUNT_W'(aw_take && aw_id_q[0] == i[0]) -
            COUNT_W'(b_take && b_id[0] == i[0] && !b_unowed);
      end
    end
  end

  assign reads_open  = reads_owed_q[0] + reads_owed_q[1];
  assign writes_open = writes_owed_q[0] + writes_owed_q[1];

  logic owed;
  assign owed = (reads_open != '0) || (writes_open != '0);

  assign unused_outputs = ^{r_data, r_resp, b_resp, ob_data[0], ob_hdr[0], tag_b_ready[0]};

`ifdef FORMAL
  // reset in the first cycle only
  logic started_q = 1'b0;
  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end
  always_comb begin
    assume (rst_ni == started_q);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni && started_q) begin
      // every owed response is given within BOUND cycles of the trigger
      answered: assert (!(32'(since_q) == BOUND) || !owed);
      // exactly one response per request
      r_owed_only: assert (!r_unowed);
      b_owed_only: assert (!b_unowed);
      r_single: assert (!r_open);
    end
  end

`else
  Answered: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (32'(since_q) == BOUND) |-> !owed);
  ROwedOnly: assert property (@(posedge clk_i) disable iff (!rst_ni) !r_unowed);
  BOwedOnly: assert property (@(posedge clk_i) disable iff (!rst_ni) !b_unowed);
  RSingle: assert property (@(posedge clk_i) disable iff (!rst_ni) !r_open);

  // triggers with responses owed, for the testbench to report
  int unsigned hits_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hits_q <= 0;
    end else if (trigger && owed) begin
      hits_q <= hits_q + 1;
    end
  end
`endif

endmodule
