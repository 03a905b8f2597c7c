`include "onx_assert.svh"

module onx_tag_bank
  import onx_pkg::*;
  import onx_tag_pkg::*;
#(
    parameter int unsigned NUM_TAGS = 256,
    parameter int unsigned BANK = 0,
    localparam int unsigned SLOT_W = $clog2(NUM_TAGS),
    localparam int unsigned GEN_W = TAG_W - SLOT_W
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              kill_i,
    input logic              width_switch_i,
    input logic [TIME_W-1:0] now_i,

    // issue
    input logic                alloc_valid_i,
    input logic [  SLOT_W-1:0] alloc_slot_i,
    input logic [OFFSET_W-1:0] alloc_start_i,
    input logic                reissue_valid_i,
    input logic [  SLOT_W-1:0] reissue_slot_i,

    // completion match stage
    input logic                    match_valid_i,
    input logic [      SLOT_W-1:0] match_slot_i,
    input logic [BYTE_COUNT_W-1:0] match_received_i,
    input logic                    match_close_i,
    input logic                    match_retry_i,

    // completion release stage
    input logic                  rel_valid_i,
    input logic     [SLOT_W-1:0] rel_slot_i,
    input logic                  rel_data_i,
    input release_t              rel_i,
    input result_e               rel_result_i,

    // retire as the table applies it
    input logic              retire_valid_i,
    input logic [SLOT_W-1:0] retire_slot_i,
    input logic              retire_hold_i,
    input logic              retire_kill_i,

    // timeout scanner
    input logic              scan_timeout_i,
    input logic              scan_stamp_i,
    input logic              scan_free_i,
    input logic              scan_fold_i,
    input logic [SLOT_W-1:0] scan_slot_i,

    // state, one entry per slot of the bank
    output logic     [  BANK_SLOTS-1:0] live_o,
    output logic     [       GEN_W-1:0] gen_o      [BANK_SLOTS],
    output phase_e                      phase_o    [BANK_SLOTS],
    output result_e                     result_o   [BANK_SLOTS],
    output logic     [BYTE_COUNT_W-1:0] received_o [BANK_SLOTS],
    output release_t                    release_o  [BANK_SLOTS],
    output logic     [       CRS_W-1:0] retries_o  [BANK_SLOTS],
    output logic     [      TIME_W-1:0] time_o     [BANK_SLOTS],
    output logic     [  BANK_SLOTS-1:0] unstamped_o
);

  localparam int unsigned BANK_W = $clog2(BANK_SLOTS);

  // generations whose top two tag bits would be 00b are never used
  localparam logic [GEN_W-1:0] GEN_FIRST = GEN_W'(1) << (GEN_W - 2);
  localparam logic [GEN_W-1:0] GEN_LAST = '1;

  function automatic logic [GEN_W-1:0] gen_next(input logic [GEN_W-1:0] gen);
    return (gen == GEN_LAST) ? GEN_FIRST : gen + GEN_W'(1);
  endfunction

  // one bit per slot of this bank
  function automatic logic [BANK_SLOTS-1:0] decode(input logic valid,
                                                   input logic [SLOT_W-1:0] slot);
    logic in_bank;
    in_bank = (32'(slot) >> BANK_W) == BANK;
    return BANK_SLOTS'(valid && in_bank) << slot[BANK_W-1:0];
  endfunction

  logic live_q[BANK_SLOTS];
  logic [GEN_W-1:0] gen_q[BANK_SLOTS];
  phase_e phase_q[BANK_SLOTS];
  result_e result_q[BANK_SLOTS];
  logic [BYTE_COUNT_W-1:0] received_q[BANK_SLOTS];
  release_t release_q[BANK_SLOTS];
  logic [CRS_W-1:0] retries_q[BANK_SLOTS];
  logic [TIME_W-1:0] time_q[BANK_SLOTS];
  logic unstamped_q[BANK_SLOTS];

  // writers
  logic [BANK_SLOTS-1:0] alloc_hit;
  logic [BANK_SLOTS-1:0] reissue_hit;
  logic [BANK_SLOTS-1:0] match_hit;
  logic [BANK_SLOTS-1:0] close_hit;
  logic [BANK_SLOTS-1:0] rel_hit;
  logic [BANK_SLOTS-1:0] retire_hit;
  logic [BANK_SLOTS-1:0] scan_hit;
  logic [BANK_SLOTS-1:0] killed;

  assign alloc_hit = decode(alloc_valid_i, alloc_slot_i);
  assign reissue_hit = decode(reissue_valid_i, reissue_slot_i);
  assign match_hit = decode(match_valid_i, match_slot_i);
  assign close_hit = decode(match_valid_i && match_close_i, match_slot_i);
  assign rel_hit = decode(rel_valid_i, rel_slot_i);
  assign retire_hit = decode(retire_valid_i, retire_slot_i);
  assign scan_hit = decode(1'b1, scan_slot_i);

  always_comb begin
    for (int unsigned s = 0; s < BANK_SLOTS; s++) begin
      killed[s] = kill_i && (phase_q[s] == PHASE_BUSY) && (result_q[s] == RESULT_NONE);
    end
  end

  // per-slot state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned s = 0; s < BANK_SLOTS; s++) begin
        live_q[s] <= 1'b0;
        gen_q[s] <= GEN_FIRST;
        phase_q[s] <= PHASE_FREE;
        result_q[s] <= RESULT_NONE;
        received_q[s] <= '0;
        release_q[s] <= '0;
        retries_q[s] <= '0;
        time_q[s] <= '0;
        unstamped_q[s] <= 1'b0;
      end
    end else begin
      for (int unsigned s = 0; s < BANK_SLOTS; s++) begin
        // open and close
        if (alloc_hit[s]) begin
          live_q[s] <= 1'b1;
        end else if (kill_i || close_hit[s] || (scan_hit[s] && scan_timeout_i)) begin
          live_q[s] <= 1'b0;
        end

        if (width_switch_i) begin
          gen_q[s] <= GEN_FIRST;
        end else if (kill_i || close_hit[s] || (scan_hit[s] && scan_timeout_i)) begin
          gen_q[s] <= gen_next(gen_q[s]);
        end

        // life cycle
        if (alloc_hit[s]) begin
          phase_q[s] <= PHASE_BUSY;
        end else if (retire_hit[s]) begin
          phase_q[s] <= retire_hold_i ? PHASE_HELD : PHASE_FREE;
        end else if (scan_hit[s] && scan_free_i) begin
          phase_q[s] <= PHASE_FREE;
        end

        if (alloc_hit[s]) begin
          result_q[s] <= RESULT_NONE;
        end else if (killed[s]) begin
          result_q[s] <= RESULT_KILL;
        end else if (scan_hit[s] && scan_timeout_i) begin
          result_q[s] <= RESULT_TIMEOUT;
        end else if (rel_hit[s] && (rel_result_i != RESULT_NONE)) begin
          result_q[s] <= rel_result_i;
        end

        // completion progress
        if (alloc_hit[s]) begin
          received_q[s] <= '0;
        end else if (match_hit[s]) begin
          received_q[s] <= match_received_i;
        end

        if (alloc_hit[s]) begin
          release_q[s] <= '{
              released: alloc_start_i,
              written: alloc_start_i,
              index: '0,
              waiting: 1'b0
          };
        end else if (rel_hit[s] && rel_data_i) begin
          release_q[s] <= rel_i;
        end else if (scan_hit[s] && scan_fold_i) begin
          release_q[s].waiting  <= 1'b0;
          release_q[s].released <= release_q[s].written;
        end

        if (alloc_hit[s]) begin
          retries_q[s] <= '0;
        end else if (match_hit[s] && match_retry_i) begin
          retries_q[s] <= retries_q[s] + CRS_W'(1);
        end

        // issue time, or the start of the hold after a timeout
        if (alloc_hit[s] || reissue_hit[s] ||
            (scan_hit[s] && (scan_timeout_i || scan_stamp_i))) begin
          time_q[s] <= now_i;
        end

        if (alloc_hit[s] || (scan_hit[s] && scan_stamp_i)) begin
          unstamped_q[s] <= 1'b0;
        end else if (killed[s] || (retire_hit[s] && retire_kill_i)) begin
          unstamped_q[s] <= 1'b1;
        end
      end
    end
  end

  for (genvar s = 0; s < BANK_SLOTS; s++) begin : gen_flags
    assign live_o[s] = live_q[s];
    assign unstamped_o[s] = unstamped_q[s];
  end

  assign gen_o = gen_q;
  assign phase_o = phase_q;
  assign result_o = result_q;
  assign received_o = received_q;
  assign release_o = release_q;
  assign retries_o = retries_q;
  assign time_o = time_q;

  // assertions
`ifndef ONX_NO_ASSERT
  logic slots_consistent;
  always_comb begin
    slots_consistent = 1'b1;
    for (int unsigned s = 0; s < BANK_SLOTS; s++) begin
      if ((live_q[s] && ((phase_q[s] != PHASE_BUSY) || (result_q[s] != RESULT_NONE))) ||
          (gen_q[s] < GEN_FIRST) || (release_q[s].released > release_q[s].written)) begin
        slots_consistent = 1'b0;
      end
    end
  end
  // a live slot is busy and open, generations never give Tag[9:8] = 00b
  `ONX_ASSERT(SlotsConsistent, clk_i, rst_ni, slots_consistent)
`endif

endmodule
