`include "onx_assert.svh"

(* keep_hierarchy *)
module onx_tag_alloc
  import onx_pkg::*;
  import onx_tag_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 256,
    localparam int unsigned SLOT_W = $clog2(NUM_TAGS),
    localparam int unsigned GEN_W = TAG_W - SLOT_W
) (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        test_mode_i,
    input logic        ido_req_i,
    input logic [15:0] root_port_id_i,
    input logic        contain_i,

    // requests from the axi slave
    input  logic     tag_req_valid_i,
    output logic     tag_req_ready_o,
    input  tag_req_t tag_req_i,

    // outbound non-posted queue
    output logic   ob_np_valid_o,
    input  logic   ob_np_ready_i,
    output ob_np_t ob_np_o,

    // slot table
    input  logic                                  free_valid_i,
    input  logic       [  SLOT_W-1:0]             free_slot_i,
    output logic                                  free_pop_o,
    input  logic       [NUM_TAGS-1:0]             live_i,
    input  logic       [NUM_TAGS-1:0][ GEN_W-1:0] gen_i,
    input  logic                      ten_i,
    input  logic                      width_pending_i,
    output logic                      alloc_valid_o,
    output logic       [  SLOT_W-1:0] alloc_slot_o,
    output logic       [OFFSET_W-1:0] alloc_start_o,
    output logic                      reissue_valid_o,
    output logic       [  SLOT_W-1:0] reissue_slot_o,
    output logic                      info_we_o,
    output logic       [  SLOT_W-1:0] info_waddr_o,
    output slot_info_t                info_wdata_o,

    // configuration retries from the completion side
    input  logic                retry_valid_i,
    output logic                retry_ready_o,
    input  logic   [SLOT_W-1:0] retry_slot_i,
    input  logic   [ GEN_W-1:0] retry_gen_i,
    input  ob_np_t              retry_np_i,

    // response order
    output logic                      burst_valid_o,
    input  logic                      burst_ready_i,
    output burst_t                    burst_o,
    output logic                      read_valid_o,
    input  logic                      read_ready_i,
    output logic         [SLOT_W-1:0] read_slot_o,
    output read_entry_t               read_o,
    output logic                      write_valid_o,
    input  logic                      write_ready_i,
    output logic         [SLOT_W-1:0] write_slot_o,
    output write_entry_t              write_o,

    // reassembly space handed back by the response side
    input logic               ring_free_valid_i,
    input logic [GRANULE_W:0] ring_free_granules_i,

    output logic busy_o
);

  localparam logic [GRANULE_W:0] RING_SIZE = (GRANULE_W + 1)'(GRANULES);

  logic run_q;

  logic a_valid_q;
  tag_req_t a_q;
  logic a_move;

  logic b_valid_q;
  issue_t b_q;
  issue_t b_d;
  logic b_fire;

  logic [OFFSET_W-1:0] origin_q;
  logic [GRANULE_W-1:0] ring_head_q;
  logic [GRANULE_W:0] ring_free_q;
  logic [GRANULE_W-1:0] burst_base_q;
  logic burst_dead_q;

  // no request is taken until the cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q <= 1'b0;
    end else begin
      run_q <= 1'b1;
    end
  end

  // input register
  assign tag_req_ready_o = run_q && (!a_valid_q || a_move);
  assign a_move = a_valid_q && (!b_valid_q || b_fire);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_valid_q <= 1'b0;
    end else if (tag_req_ready_o) begin
      a_valid_q <= tag_req_valid_i;
    end else if (a_move) begin
      a_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tag_req_ready_o && tag_req_valid_i) begin
      a_q <= tag_req_i;
    end
  end

  // header, reassembly span and slot facts
  always_comb begin
    logic is_mem;
    logic is_write;
    logic wide;
    logic [5:0] beat_bytes;
    logic [4:0] first_lane;
    logic [13:0] span;
    logic [BYTE_COUNT_W:0] dword_bytes;
    logic [9:0] dwords;
    logic [OFFSET_W-1:0] offset;
    tlp_dw0_t dw0;
    req_dw1_t dw1;
    cfg_dw2_t target;

    is_mem = a_q.kind == REQ_MEM_READ;
    is_write = a_q.kind == REQ_CFG_WRITE;
    wide = a_q.addr[63:32] != '0;

    // the first beat starts at the burst address aligned to the beat size
    beat_bytes = 6'd1 << a_q.axi_size;
    first_lane = a_q.axi_addr_lo & ~(beat_bytes[4:0] - 5'd1);
    span = 14'(first_lane) + ((14'(a_q.axi_len) + 14'd1) << a_q.axi_size);

    dword_bytes = (BYTE_COUNT_W + 1)'(a_q.addr[1:0]) + (BYTE_COUNT_W + 1)'(a_q.byte_count) +
        (BYTE_COUNT_W + 1)'(3);
    dwords = 10'(dword_bytes >> 2);

    if (!is_mem) begin
      offset = OFFSET_W'({a_q.addr[4:2], 2'b00});
    end else if (a_q.first) begin
      offset = OFFSET_W'(a_q.addr[4:0]);
    end else begin
      offset = a_q.addr[OFFSET_W-1:0] - origin_q;
    end

    target = '{
        bus: a_q.addr[27:20],
        device: a_q.addr[19:15],
        func: a_q.addr[14:12],
        reserved_hi: '0,
        ext_reg: a_q.addr[11:8],
        reg_num: a_q.addr[7:2],
        reserved_lo: '0
    };

    dw0 = '0;
    dw1 = '0;
    dw1.requester_id = root_port_id_i;
    dw1.first_be = a_q.first_be;
    b_d = '0;
    if (is_mem) begin
      dw0.fmt = wide ? FMT_4DW : FMT_3DW;
      dw0.tlp_type = TYPE_MEM;
      dw0.ido = ido_req_i;
      dw0.ro = a_q.ro;
      dw0.ns = a_q.ns;
      dw0.length = dwords;
      dw1.last_be = a_q.last_be;
      if (wide) begin
        b_d.np.hdr[2] = a_q.addr[63:32];
        b_d.np.hdr[3] = {a_q.addr[31:2], 2'b00};
      end else begin
        b_d.np.hdr[2] = {a_q.addr[31:2], 2'b00};
      end
    end else begin
      dw0.fmt = is_write ? FMT_3DW_DATA : FMT_3DW;
      dw0.tlp_type = a_q.cfg_type1 ? TYPE_CFG1 : TYPE_CFG0;
      dw0.length = 10'd1;
      b_d.np.hdr[2] = target;
      b_d.np.data = a_q.wdata;
    end
    b_d.np.hdr[0] = dw0;
    b_d.np.hdr[1] = dw1;

    b_d.kind = a_q.kind;
    b_d.first = a_q.first;
    b_d.last = a_q.last;
    b_d.axi_id = a_q.axi_id;
    b_d.axi_len = a_q.axi_len;
    b_d.axi_size = a_q.axi_size;
    b_d.first_end = OFFSET_W'(first_lane) + OFFSET_W'(beat_bytes);
    b_d.byte_count = a_q.byte_count;
    if (!a_q.first || is_write) begin
      b_d.granules = '0;
    end else if (is_mem) begin
      b_d.granules = (GRANULE_W + 1)'(span[13:5]) + (GRANULE_W + 1)'(span[4:0] != '0);
    end else begin
      b_d.granules = (GRANULE_W + 1)'(1);
    end

    b_d.info.kind = a_q.kind;
    b_d.info.start = offset;
    b_d.info.total = a_q.byte_count;
    b_d.info.lower_addr = a_q.addr[6:0];
    b_d.info.vendor_id = (a_q.kind == REQ_CFG_READ) && (a_q.addr[11:2] == '0) &&
        (a_q.first_be[1:0] == 2'b11);
    b_d.info.cfg_type1 = a_q.cfg_type1;
    b_d.info.first_be = a_q.first_be;
    b_d.info.cfg_target = target;
    b_d.info.wdata = a_q.wdata;
  end

  // later requests of a burst are placed relative to its first granule, so nothing may come
  // between the requests of one burst
  logic burst_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      origin_q <= '0;
    end else if (a_move && a_q.first) begin
      origin_q <= {a_q.addr[OFFSET_W-1:5], 5'b00000};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_open_q <= 1'b0;
    end else if (a_move) begin
      burst_open_q <= !a_q.last;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
    end else if (a_move) begin
      b_valid_q <= 1'b1;
    end else if (b_fire) begin
      b_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (a_move) begin
      b_q <= b_d;
    end
  end

  // issue stage
  logic out_ready;
  logic out_push;
  ob_np_t out_data;
  logic [1:0] out_count;
  logic out_valid;

  logic retry_ok;
  logic retry_send;
  logic is_read;
  logic dead;
  logic queues_ok;
  logic width_hold;
  logic space_ok;
  logic issue;
  logic [TAG_W-1:0] tag;
  ob_np_t new_np;

  assign retry_ok = live_i[retry_slot_i] && (gen_i[retry_slot_i] == retry_gen_i) && !contain_i;
  assign retry_send = retry_valid_i && retry_ok && out_ready;
  assign retry_ready_o = retry_valid_i && (!retry_ok || out_ready);

  assign is_read = b_q.kind != REQ_CFG_WRITE;
  assign dead = contain_i || (!b_q.first && burst_dead_q);
  assign queues_ok = is_read ? (read_ready_i && (!b_q.first || burst_ready_i)) : write_ready_i;
  // a width change stops new bursts, and the burst in progress finishes with the old width
  assign width_hold = width_pending_i && b_q.first;
  // A retry at the head holds new requests back whether or not it is still wanted, so the slot
  // check on the retry does not reach the issue decision.
  // the free slot comes last, as the table's width change reaches it late
  assign space_ok = !width_hold && (b_q.granules <= ring_free_q) && out_ready && !retry_valid_i &&
      free_valid_i;
  assign b_fire = b_valid_q && queues_ok && (dead || space_ok);
  assign issue = b_fire && !dead;

  // tag value: {generation, slot} with 10-bit tags, the slot alone otherwise
  assign tag = ten_i ? {gen_i[free_slot_i], free_slot_i} : TAG_W'(free_slot_i);

  always_comb begin
    tlp_dw0_t dw0;
    new_np = b_q.np;
    dw0 = new_np.hdr[0];
    dw0.tag9 = tag[9];
    dw0.tag8 = tag[8];
    new_np.hdr[0] = dw0;
    new_np.hdr[1][15:8] = tag[7:0];
  end

  assign free_pop_o = issue;
  assign alloc_valid_o = issue;
  assign alloc_slot_o = free_slot_i;
  assign alloc_start_o = b_q.info.start;
  assign reissue_valid_o = retry_send;
  assign reissue_slot_o = retry_slot_i;

  assign info_we_o = issue;
  assign info_waddr_o = free_slot_i;
  always_comb begin
    info_wdata_o = b_q.info;
    info_wdata_o.ring_base = b_q.first ? ring_head_q : burst_base_q;
  end

  // response order entries
  assign burst_valid_o = b_fire && is_read && b_q.first;
  always_comb begin
    burst_o = '{
        dead: dead,
        kind: b_q.kind,
        axi_id: b_q.axi_id,
        axi_len: b_q.axi_len,
        axi_size: b_q.axi_size,
        first_end: b_q.first_end,
        ring_base: ring_head_q,
        granules: dead ? '0 : b_q.granules
    };
  end

  assign read_valid_o = b_fire && is_read;
  assign read_slot_o = free_slot_i;
  assign read_o = '{
          dead: dead,
          last: b_q.last,
          limit: b_q.info.start + OFFSET_W'(b_q.byte_count)
      };

  assign write_valid_o = b_fire && !is_read;
  assign write_slot_o = free_slot_i;
  assign write_o = '{dead: dead, axi_id: b_q.axi_id};

  // reassembly ring, allocated in request order. The free count is formed for each case of taking
  // and returning space, so the issue decision and the response side's return only pick one.
  logic [GRANULE_W:0] ring_returned;
  logic [GRANULE_W:0] ring_next[4];

  assign ring_returned = ring_free_q + ring_free_granules_i;
  assign ring_next[0] = ring_free_q;
  assign ring_next[1] = ring_returned;
  assign ring_next[2] = ring_free_q - b_q.granules;
  assign ring_next[3] = ring_returned - b_q.granules;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_head_q  <= '0;
      ring_free_q  <= RING_SIZE;
      burst_base_q <= '0;
      burst_dead_q <= 1'b0;
    end else begin
      if (issue && b_q.first) begin
        ring_head_q  <= ring_head_q + b_q.granules[GRANULE_W-1:0];
        burst_base_q <= ring_head_q;
      end
      ring_free_q <= ring_next[{issue && b_q.first, ring_free_valid_i}];
      if (b_fire && b_q.first) begin
        burst_dead_q <= dead;
      end else if (b_fire && dead) begin
        burst_dead_q <= 1'b1;
      end
    end
  end

  // outbound queue: nothing leaves while the port is contained
  assign out_push = issue || retry_send;
  assign out_data = retry_send ? retry_np_i : new_np;

  onx_fifo #(
      .WIDTH($bits(ob_np_t)),
      .DEPTH(2),
      .RAM  (1'b0)
  ) u_out_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .test_mode_i(test_mode_i),
      .in_valid_i (out_push),
      .in_ready_o (out_ready),
      .in_data_i  (out_data),
      .out_valid_o(out_valid),
      .out_ready_i(ob_np_ready_i || contain_i),
      .out_data_o (ob_np_o),
      .count_o    (out_count)
  );

  assign ob_np_valid_o = out_valid && !contain_i;

  assign busy_o = a_valid_q || b_valid_q || out_valid || retry_valid_i;

  // assertions
  `ONX_ASSERT_KNOWN(ReqValidKnown, clk_i, rst_ni, tag_req_valid_i)
  `ONX_ASSERT(ReqHeld, clk_i, rst_ni,
              tag_req_valid_i && !tag_req_ready_o && run_q |=> tag_req_valid_i && $stable(tag_req_i
                                                                                             ))
  `ONX_ASSERT(
      NpHeld, clk_i, rst_ni,
      ob_np_valid_o && !ob_np_ready_i && !contain_i |=> (ob_np_valid_o || contain_i) && $stable
      (ob_np_o))
  `ONX_ASSERT_KNOWN(NpValidKnown, clk_i, rst_ni, ob_np_valid_o)
  `ONX_ASSERT(
      CfgSingleBeat, clk_i, rst_ni,
      b_valid_q && (b_q.kind != REQ_MEM_READ) |-> b_q.first && b_q.last && (b_q.axi_len == '0))
  `ONX_ASSERT(BurstFitsRing, clk_i, rst_ni, b_valid_q |-> 32'(b_q.granules) <= BURST_GRANULES_MAX)
  `ONX_ASSERT(RingBound, clk_i, rst_ni, ring_free_q <= RING_SIZE)
  `ONX_ASSERT(RingNoUnderflow, clk_i, rst_ni, issue && b_q.first |-> b_q.granules <= ring_free_q)
  `ONX_ASSERT(LaterRequestAligned, clk_i, rst_ni,
              b_valid_q && (b_q.kind == REQ_MEM_READ) && !b_q.first |-> b_q.info.start[4:0] == '0)
  `ONX_ASSERT(
      ReadSize, clk_i, rst_ni,
      b_valid_q && (b_q.kind == REQ_MEM_READ) |-> (b_q.byte_count != '0) && (b_q.byte_count <= BYTE_COUNT_W'(4096)))
  `ONX_ASSERT(BeatSize, clk_i, rst_ni, a_valid_q |-> a_q.axi_size <= 3'd5)
  `ONX_ASSERT(BurstWhole, clk_i, rst_ni,
              a_valid_q |-> (a_q.first == !burst_open_q) &&
              (!burst_open_q || a_q.kind == REQ_MEM_READ))
  `ONX_ASSERT(OutHasRoom, clk_i, rst_ni, out_push |-> out_ready)
  `ONX_ASSERT(OneOutSource, clk_i, rst_ni, !(issue && retry_send))
  `ONX_ASSERT(OutCountBound, clk_i, rst_ni, out_count <= 2'd2)

endmodule
