`include "onx_assert.svh"

module onx_ord_ob_queue
  import onx_pkg::*;
#(
    parameter int unsigned P_WORDS = OB_P_WORDS,
    parameter int unsigned P_BURSTS = OB_P_BURSTS,
    parameter int unsigned NP_ENTRIES = OB_NP_ENTRIES,
    parameter int unsigned CPL_HDRS = OB_CPL_HDRS,
    parameter int unsigned CPL_WORDS = OB_CPL_WORDS,
    parameter int unsigned STAMP_W = 7
) (
    // host side
    input  logic                         aclk_i,
    input  logic                         aresetn_i,
    input  logic                         test_mode_i,
    input  logic                         ob_p_data_valid_i,
    output logic                         ob_p_data_ready_o,
    input  ob_word_t                     ob_p_data_i,
    input  logic                         ob_p_hdr_valid_i,
    output logic                         ob_p_hdr_ready_o,
    input  ob_burst_t                    ob_p_hdr_i,
    output logic       [            7:0] ob_p_words_free_o,
    output logic       [            5:0] ob_p_hdrs_free_o,
    input  logic                         ob_np_valid_i,
    output logic                         ob_np_ready_o,
    input  ob_np_t                       ob_np_i,
    input  logic                         ob_cpl_hdr_valid_i,
    output logic                         ob_cpl_hdr_ready_o,
    input  tlp_desc_t                    ob_cpl_hdr_i,
    input  logic                         ob_cpl_data_valid_i,
    output logic                         ob_cpl_data_ready_o,
    input  host_beat_t                   ob_cpl_data_i,
    input  logic                         ob_cpl_flush_i,
    input  logic                         ob_cpl_hold_i,
    output logic                         ob_restart_o,
    // link side
    input  logic                         link_clk_i,
    input  logic                         link_rst_ni,
    output logic                         l_restart_o,
    output logic       [    STAMP_W-1:0] l_p_count_o,
    output logic                         l_burst_valid_o,
    input  logic                         l_burst_ready_i,
    output ob_burst_t                    l_burst_o,
    output logic       [    STAMP_W-1:0] l_burst_np_stamp_o,
    output logic       [    STAMP_W-1:0] l_burst_cpl_stamp_o,
    output logic                         l_strb_valid_o,
    input  logic                         l_strb_ready_i,
    output logic       [HOST_STRB_W-1:0] l_strb_o,
    output logic                         l_strb_last_o,
    output logic                         l_data_valid_o,
    input  logic                         l_data_ready_i,
    output logic       [HOST_DATA_W-1:0] l_data_o,
    output logic                         l_np_valid_o,
    input  logic                         l_np_ready_i,
    output ob_np_t                       l_np_o,
    output logic       [    STAMP_W-1:0] l_np_stamp_o,
    output logic                         l_cpl_valid_o,
    input  logic                         l_cpl_ready_i,
    output tlp_desc_t                    l_cpl_o,
    output logic       [    STAMP_W-1:0] l_cpl_stamp_o,
    output logic                         l_cpl_data_valid_o,
    input  logic                         l_cpl_data_ready_i,
    output logic       [HOST_DATA_W-1:0] l_cpl_data_o
);

  localparam int unsigned P_WORDS_W = $clog2(P_WORDS + 1);
  localparam int unsigned P_BURSTS_W = $clog2(P_BURSTS + 1);
  localparam int unsigned NP_W = $clog2(NP_ENTRIES + 1);
  localparam int unsigned CPL_HDRS_W = $clog2(CPL_HDRS + 1);
  localparam int unsigned CPL_WORDS_W = $clog2(CPL_WORDS + 1);
  localparam int unsigned BURST_ENTRY_W = $bits(ob_burst_t) + 2 * STAMP_W;
  localparam int unsigned NP_ENTRY_W = $bits(ob_np_t) + STAMP_W;
  localparam int unsigned CPL_ENTRY_W = $bits(tlp_desc_t) + STAMP_W;

  // every distance the link side compares is at most a queue depth and its output register
  if ((2 ** STAMP_W) <= P_BURSTS + 1 || (2 ** STAMP_W) <= NP_ENTRIES + 2 ||
      (2 ** STAMP_W) <= CPL_HDRS + 2) begin : gen_stamp_check
    $error("onx_ord_ob_queue: STAMP_W too small for the queue depths");
  end

  logic p_data_peer_rst, p_strb_peer_rst, p_hdr_peer_rst, np_peer_rst;
  logic cpl_hdr_peer_rst, cpl_data_peer_rst;
  logic p_data_rpeer, p_strb_rpeer, p_hdr_rpeer, np_rpeer, cpl_hdr_rpeer, cpl_data_rpeer;
  logic host_restart;

  logic p_data_w_ready, p_strb_w_ready, p_hdr_w_ready, np_w_ready;
  logic cpl_hdr_w_ready, cpl_data_w_ready;
  logic [P_WORDS_W-1:0] p_data_free, p_strb_free;
  logic [P_BURSTS_W-1:0] p_hdr_free;
  logic [NP_W-1:0] np_free_unused;
  logic [CPL_HDRS_W-1:0] cpl_hdr_free_unused;
  logic [CPL_WORDS_W-1:0] cpl_data_free_unused;

  logic [STAMP_W-1:0] p_count_q, np_count_q, cpl_count_q, p_stamp;

  // posted burst assembly
  logic p_data_room_q, p_hdr_room_q, p_open_q;
  logic [8:0] p_words_q;
  logic p_data_fire, p_hdr_fire, p_match, p_accept;
  logic p_stage_word_valid_q, p_stage_hdr_valid_q, p_stage_match_q;
  ob_word_t p_stage_word_q;
  ob_burst_t p_stage_hdr_q;
  logic [STAMP_W-1:0] p_stage_np_stamp_q, p_stage_cpl_stamp_q;
  logic p_hold_valid_q;
  ob_word_t p_hold_q;
  logic p_publish, p_abort, p_write, p_words_ok, p_push, p_hdr_push;
  logic [1:0] p_held;
  logic [P_WORDS_W-1:0] p_words_held, p_need_stay, p_need_take;
  logic [P_BURSTS_W-1:0] p_hdr_need_stay, p_hdr_need_take;
  logic p_data_room_stay, p_data_room_take, p_hdr_room_stay, p_hdr_room_take;

  // completion assembly
  logic cpl_hold_valid_q;
  logic [HOST_DATA_W-1:0] cpl_hold_q;
  logic [8:0] cpl_beats_q;
  logic [LEN_W-1:0] cpl_expect;
  logic cpl_data_fire, cpl_hdr_fire, cpl_match, cpl_push, cpl_publish, cpl_abort;
  logic cpl_cut, cpl_drop_q, cpl_dropping, cpl_skip_beat, cpl_held_beat, cpl_held_hdr;
  logic np_fire;

  assign host_restart = p_data_peer_rst || p_strb_peer_rst || p_hdr_peer_rst || np_peer_rst ||
                        cpl_hdr_peer_rst || cpl_data_peer_rst;
  assign ob_restart_o = host_restart;

  // A word or header is taken into a stage register and written to the crossings a cycle later, so
  // the host's valid and header never reach the crossings' free counts. A word is taken only while
  // the crossing runs, so a restart never splits what the host has handed over.
  assign ob_p_data_ready_o = p_data_room_q && !host_restart;
  assign ob_p_hdr_ready_o = p_hdr_room_q && p_open_q && !host_restart;
  assign p_data_fire = ob_p_data_valid_i && ob_p_data_ready_o;
  assign p_hdr_fire = ob_p_hdr_valid_i && ob_p_hdr_ready_o;

  // a burst cut short by a restart is dropped with its words
  assign p_match = p_words_q == {1'b0, ob_p_hdr_i.words};
  assign p_accept = p_hdr_fire && p_match;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      p_open_q  <= 1'b0;
      p_words_q <= '0;
    end else if (host_restart) begin
      p_open_q  <= 1'b0;
      p_words_q <= '0;
    end else begin
      if (p_data_fire) begin
        p_open_q <= 1'b1;
      end else if (p_hdr_fire) begin
        p_open_q <= 1'b0;
      end
      if (p_hdr_fire) begin
        p_words_q <= {8'b0, p_data_fire};
      end else if (p_data_fire) begin
        p_words_q <= p_words_q + 9'd1;
      end
    end
  end

  // Ready counts the held and staged words and the staged header as written. Every word taken then
  // has room in both crossings when the stage writes it, and the stage never waits. The ready
  // for the next cycle is formed with and without a transfer in this one, and the transfer selects.
  assign p_held = 2'(p_hold_valid_q) + 2'(p_stage_word_valid_q);
  assign p_words_held = P_WORDS_W'(p_held);
  assign p_need_stay = p_words_held + P_WORDS_W'(1);
  assign p_need_take = p_words_held + P_WORDS_W'(2);
  assign p_data_room_stay = (p_data_free >= p_need_stay) && (p_strb_free >= p_need_stay);
  assign p_data_room_take = (p_data_free >= p_need_take) && (p_strb_free >= p_need_take);
  assign p_hdr_need_stay = P_BURSTS_W'(p_stage_hdr_valid_q) + P_BURSTS_W'(1);
  assign p_hdr_need_take = P_BURSTS_W'(p_stage_hdr_valid_q) + P_BURSTS_W'(2);
  assign p_hdr_room_stay = p_hdr_free >= p_hdr_need_stay;
  assign p_hdr_room_take = p_hdr_free >= p_hdr_need_take;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      p_data_room_q <= 1'b0;
      p_hdr_room_q  <= 1'b0;
    end else begin
      p_data_room_q <= p_data_fire ? p_data_room_take : p_data_room_stay;
      p_hdr_room_q  <= p_hdr_fire ? p_hdr_room_take : p_hdr_room_stay;
    end
  end

  // stage
  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      p_stage_word_valid_q <= 1'b0;
      p_stage_hdr_valid_q  <= 1'b0;
      p_stage_match_q      <= 1'b0;
    end else begin
      p_stage_word_valid_q <= p_data_fire;
      p_stage_hdr_valid_q  <= p_hdr_fire;
      if (p_hdr_fire) begin
        p_stage_match_q <= p_match;
      end
    end
  end

  always_ff @(posedge aclk_i) begin
    if (p_data_fire) begin
      p_stage_word_q <= ob_p_data_i;
    end
    if (p_hdr_fire) begin
      p_stage_hdr_q       <= ob_p_hdr_i;
      p_stage_np_stamp_q  <= np_count_q;
      p_stage_cpl_stamp_q <= cpl_count_q;
    end
  end

  // Posted data is held back one word, so the burst is published with its header. A header staged
  // with a word closes the burst before that word, which starts the next one.
  assign p_publish = p_stage_hdr_valid_q && p_stage_match_q;
  assign p_abort = p_stage_hdr_valid_q && !p_stage_match_q;
  assign p_write = p_hold_valid_q && ((p_stage_word_valid_q && !p_abort) || p_publish);

  // the crossings refuse a write only in the first cycle of a restart, which empties them anyway
  assign p_words_ok = p_data_w_ready && p_strb_w_ready && (!p_publish || p_hdr_w_ready);
  assign p_push = p_write && p_words_ok;
  assign p_hdr_push = p_publish && p_words_ok;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      p_hold_valid_q <= 1'b0;
    end else if (host_restart) begin
      p_hold_valid_q <= 1'b0;
    end else if (p_stage_word_valid_q) begin
      p_hold_valid_q <= 1'b1;
    end else if (p_stage_hdr_valid_q) begin
      p_hold_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (p_stage_word_valid_q) begin
      p_hold_q <= p_stage_word_q;
    end
  end

  // completion data is held back the same way
  assign cpl_expect = LEN_W'((32'(ob_cpl_hdr_i.len_dw) + 32'd7) >> 3);

  // A flush cuts the completion being handed over: its written beats are aborted and the rest of
  // it, up to and including its header, is taken and dropped. The producer drops whole completions
  // of its own, so only the one it had started can still arrive.
  assign cpl_cut = ob_cpl_flush_i && cpl_hold_valid_q && !cpl_drop_q;
  assign cpl_dropping = cpl_drop_q || cpl_cut;
  assign cpl_skip_beat = cpl_dropping && !ob_cpl_data_i.sop;

  // While the link side still discards what a release left behind, a completion that has not
  // started waits, so that the discard cannot take it. One already started is let through.
  assign cpl_held_beat = ob_cpl_hold_i && ob_cpl_data_i.sop;
  assign cpl_held_hdr = ob_cpl_hold_i && (ob_cpl_hdr_i.len_dw == '0);

  assign ob_cpl_data_ready_o = !host_restart && (cpl_skip_beat || (cpl_data_w_ready && !cpl_held_beat));
  assign ob_cpl_hdr_ready_o = !host_restart &&
                              (cpl_dropping || (cpl_hdr_w_ready && cpl_data_w_ready && !cpl_held_hdr));
  assign cpl_data_fire = ob_cpl_data_valid_i && ob_cpl_data_ready_o && !cpl_skip_beat;
  assign cpl_hdr_fire = ob_cpl_hdr_valid_i && ob_cpl_hdr_ready_o && !cpl_dropping;
  assign cpl_match = 32'(cpl_beats_q) == 32'(cpl_expect);
  assign cpl_publish = cpl_hdr_fire && cpl_match;
  assign cpl_abort = (cpl_hdr_fire && !cpl_match && cpl_beats_q != '0) || cpl_cut;
  assign cpl_push = cpl_hold_valid_q && !cpl_cut && ((cpl_data_fire && !cpl_abort) || cpl_publish);

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      cpl_hold_valid_q <= 1'b0;
      cpl_beats_q      <= '0;
      cpl_drop_q       <= 1'b0;
    end else if (host_restart) begin
      cpl_hold_valid_q <= 1'b0;
      cpl_beats_q      <= '0;
      cpl_drop_q       <= 1'b0;
    end else begin
      if (cpl_data_fire) begin
        cpl_hold_valid_q <= 1'b1;
      end else if (cpl_hdr_fire || cpl_cut) begin
        cpl_hold_valid_q <= 1'b0;
      end
      if (cpl_hdr_fire || cpl_cut) begin
        cpl_beats_q <= {8'b0, cpl_data_fire};
      end else if (cpl_data_fire) begin
        cpl_beats_q <= cpl_beats_q + 9'd1;
      end
      cpl_drop_q <= cpl_dropping && !ob_cpl_hdr_valid_i;
    end
  end

  always_ff @(posedge aclk_i) begin
    if (cpl_data_fire) begin
      cpl_hold_q <= ob_cpl_data_i.data;
    end
  end

  // enqueue counts, taken when the host hands an entry over; within a cycle the posted burst counts
  // as first
  assign np_fire = ob_np_valid_i && ob_np_ready_o;
  assign p_stamp = p_count_q + STAMP_W'(p_accept);

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      p_count_q   <= '0;
      np_count_q  <= '0;
      cpl_count_q <= '0;
    end else if (host_restart) begin
      p_count_q   <= '0;
      np_count_q  <= '0;
      cpl_count_q <= '0;
    end else begin
      p_count_q   <= p_stamp;
      np_count_q  <= np_count_q + STAMP_W'(np_fire);
      cpl_count_q <= cpl_count_q + STAMP_W'(cpl_publish);
    end
  end

  assign ob_np_ready_o = !host_restart && np_w_ready;

  // Free space less the held and staged words and the staged header. Each crossing's count is
  // worked out on its own and the smaller picked after, so the compare runs beside the subtracts.
  logic p_data_smaller, p_data_short, p_strb_short;
  logic [P_WORDS_W-1:0] p_data_left, p_strb_left;

  assign p_data_smaller = p_data_free < p_strb_free;
  assign p_data_left = p_data_free - p_words_held;
  assign p_strb_left = p_strb_free - p_words_held;
  assign p_data_short = p_data_free <= p_words_held;
  assign p_strb_short = p_strb_free <= p_words_held;
  assign ob_p_words_free_o = (host_restart || (p_data_smaller ? p_data_short : p_strb_short)) ? '0 :
                             8'(p_data_smaller ? p_data_left : p_strb_left);
  assign ob_p_hdrs_free_o = (host_restart || (p_hdr_free <= P_BURSTS_W'(p_stage_hdr_valid_q))) ?
                            '0 : 6'(p_hdr_free - P_BURSTS_W'(p_stage_hdr_valid_q));

  // crossings
  logic [4:0] last_unused;
  onx_async_fifo #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(P_WORDS)
  ) u_p_data (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (p_push),
      .w_ready_o   (p_data_w_ready),
      .w_data_i    (p_hold_q.data),
      .w_last_i    (p_publish),
      .w_abort_i   (p_abort),
      .w_free_o    (p_data_free),
      .w_peer_rst_o(p_data_peer_rst),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (l_data_valid_o),
      .r_ready_i   (l_data_ready_i),
      .r_data_o    (l_data_o),
      .r_last_o    (last_unused[0]),
      .r_peer_rst_o(p_data_rpeer)
  );

  onx_async_fifo #(
      .WIDTH(HOST_STRB_W),
      .DEPTH(P_WORDS)
  ) u_p_strb (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (p_push),
      .w_ready_o   (p_strb_w_ready),
      .w_data_i    (p_hold_q.strb),
      .w_last_i    (p_publish),
      .w_abort_i   (p_abort),
      .w_free_o    (p_strb_free),
      .w_peer_rst_o(p_strb_peer_rst),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (l_strb_valid_o),
      .r_ready_i   (l_strb_ready_i),
      .r_data_o    (l_strb_o),
      .r_last_o    (l_strb_last_o),
      .r_peer_rst_o(p_strb_rpeer)
  );

  onx_async_fifo #(
      .WIDTH(BURST_ENTRY_W),
      .DEPTH(P_BURSTS)
  ) u_p_hdr (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (p_hdr_push),
      .w_ready_o   (p_hdr_w_ready),
      .w_data_i    ({p_stage_hdr_q, p_stage_np_stamp_q, p_stage_cpl_stamp_q}),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (p_hdr_free),
      .w_peer_rst_o(p_hdr_peer_rst),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (l_burst_valid_o),
      .r_ready_i   (l_burst_ready_i),
      .r_data_o    ({l_burst_o, l_burst_np_stamp_o, l_burst_cpl_stamp_o}),
      .r_last_o    (last_unused[1]),
      .r_peer_rst_o(p_hdr_rpeer)
  );

  onx_async_fifo #(
      .WIDTH(NP_ENTRY_W),
      .DEPTH(NP_ENTRIES)
  ) u_np (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (np_fire),
      .w_ready_o   (np_w_ready),
      .w_data_i    ({ob_np_i, p_stamp}),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (np_free_unused),
      .w_peer_rst_o(np_peer_rst),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (l_np_valid_o),
      .r_ready_i   (l_np_ready_i),
      .r_data_o    ({l_np_o, l_np_stamp_o}),
      .r_last_o    (last_unused[2]),
      .r_peer_rst_o(np_rpeer)
  );

  onx_async_fifo #(
      .WIDTH(CPL_ENTRY_W),
      .DEPTH(CPL_HDRS)
  ) u_cpl_hdr (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (cpl_publish),
      .w_ready_o   (cpl_hdr_w_ready),
      .w_data_i    ({ob_cpl_hdr_i, p_stamp}),
      .w_last_i    (1'b1),
      .w_abort_i   (1'b0),
      .w_free_o    (cpl_hdr_free_unused),
      .w_peer_rst_o(cpl_hdr_peer_rst),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (l_cpl_valid_o),
      .r_ready_i   (l_cpl_ready_i),
      .r_data_o    ({l_cpl_o, l_cpl_stamp_o}),
      .r_last_o    (last_unused[3]),
      .r_peer_rst_o(cpl_hdr_rpeer)
  );

  onx_async_fifo #(
      .WIDTH(HOST_DATA_W),
      .DEPTH(CPL_WORDS)
  ) u_cpl_data (
      .wclk_i      (aclk_i),
      .wrst_ni     (aresetn_i),
      .test_mode_i (test_mode_i),
      .w_valid_i   (cpl_push),
      .w_ready_o   (cpl_data_w_ready),
      .w_data_i    (cpl_hold_q),
      .w_last_i    (cpl_publish),
      .w_abort_i   (cpl_abort),
      .w_free_o    (cpl_data_free_unused),
      .w_peer_rst_o(cpl_data_peer_rst),
      .rclk_i      (link_clk_i),
      .rrst_ni     (link_rst_ni),
      .r_valid_o   (l_cpl_data_valid_o),
      .r_ready_i   (l_cpl_data_ready_i),
      .r_data_o    (l_cpl_data_o),
      .r_last_o    (last_unused[4]),
      .r_peer_rst_o(cpl_data_rpeer)
  );

  // The posted count also crosses on its own for the PME_Turn_Off position. It is a Gray count
  // written in the cycle the stage publishes the burst, a cycle after the count, and synchronized like
  // the queue's own count, so the link side sees it one cycle after the burst becomes readable.
  logic [STAMP_W-1:0] p_count_gray_q;
  logic [STAMP_W-1:0] p_count_gray_link;

  always_ff @(posedge aclk_i or negedge aresetn_i) begin
    if (!aresetn_i) begin
      p_count_gray_q <= '0;
    end else if (host_restart) begin
      p_count_gray_q <= '0;
    end else begin
      p_count_gray_q <= p_count_q ^ (p_count_q >> 1);
    end
  end

  onx_sync #(
      .WIDTH(STAMP_W)
  ) u_p_count_sync (
      .clk_i (link_clk_i),
      .rst_ni(link_rst_ni),
      .d_i   (p_count_gray_q),
      .q_o   (p_count_gray_link)
  );

  always_ff @(posedge link_clk_i or negedge link_rst_ni) begin
    if (!link_rst_ni) begin
      l_p_count_o <= '0;
    end else begin
      for (int i = 0; i < STAMP_W; i++) begin
        l_p_count_o[i] <= ^(p_count_gray_link >> i);
      end
    end
  end

  assign l_restart_o = p_data_rpeer || p_strb_rpeer || p_hdr_rpeer || np_rpeer || cpl_hdr_rpeer ||
                       cpl_data_rpeer;

  // host side
  // A containment of the port withdraws a posted, non-posted or completion offer, and a cancelled
  // posted burst replaces its header. Only the producers see the containment, so they check that an
  // offer is otherwise held until taken. Here a withdrawal is allowed, but a held offer must not
  // change.
  `ONX_ASSERT(PDataHeld, aclk_i, aresetn_i,
              ob_p_data_valid_i && !ob_p_data_ready_o |=> !ob_p_data_valid_i || $stable(ob_p_data_i))
  `ONX_ASSERT(NpHeld, aclk_i, aresetn_i,
              ob_np_valid_i && !ob_np_ready_o |=> !ob_np_valid_i || $stable(ob_np_i))
  `ONX_ASSERT(CplHdrHeld, aclk_i, aresetn_i,
              ob_cpl_hdr_valid_i && !ob_cpl_hdr_ready_o |=> !ob_cpl_hdr_valid_i || $stable(ob_cpl_hdr_i))
  `ONX_ASSERT(CplDataHeld, aclk_i, aresetn_i,
              ob_cpl_data_valid_i && !ob_cpl_data_ready_o |=>
              !ob_cpl_data_valid_i || $stable(ob_cpl_data_i))
  `ONX_ASSERT(BurstHasWords, aclk_i, aresetn_i, ob_p_hdr_valid_i |-> ob_p_hdr_i.words != '0)
  `ONX_ASSERT(BurstFitsQueue, aclk_i, aresetn_i,
              ob_p_hdr_valid_i |-> 32'(ob_p_hdr_i.words) <= P_WORDS)
  `ONX_ASSERT(WordsNotPastBurst, aclk_i, aresetn_i, 32'(p_words_q) <= P_WORDS)
  `ONX_ASSERT(StageWritten, aclk_i, aresetn_i,
              ((p_write || p_publish) && !host_restart) |-> p_words_ok)
  `ONX_ASSERT(PublishHasWord, aclk_i, aresetn_i, p_publish |-> p_hold_valid_q)
  `ONX_ASSERT(HeldWithinSpace, aclk_i, aresetn_i,
              !host_restart |-> ((p_data_free >= p_words_held) && (p_strb_free >= p_words_held)))
  `ONX_ASSERT(CplPushAccepted, aclk_i, aresetn_i, cpl_push |-> cpl_data_w_ready)
  `ONX_ASSERT(CplPublishHasWord, aclk_i, aresetn_i,
              (cpl_publish && cpl_expect != '0) |-> cpl_hold_valid_q)
  `ONX_ASSERT(CplCutHasData, aclk_i, aresetn_i,
              (cpl_drop_q && ob_cpl_hdr_valid_i) |-> ob_cpl_hdr_i.len_dw != '0)
  `ONX_ASSERT(CplCutNoStart, aclk_i, aresetn_i,
              (cpl_drop_q && ob_cpl_data_valid_i && ob_cpl_data_i.sop) |-> ob_cpl_hdr_valid_i)
  `ONX_ASSERT(CplSingleClass, aclk_i, aresetn_i,
              ob_cpl_hdr_valid_i |-> ob_cpl_hdr_i.cls == CLASS_CPL)

endmodule
