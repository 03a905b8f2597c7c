`include "onx_assert.svh"

module onx_axi_slv_id_track
  import onx_pkg::*;
  import onx_axi_slv_pkg::*;
#(
    parameter int unsigned COUNT_W = 6
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic    [S_AXI_ID_W-1:0] check_id_i,
    input  target_t                  check_target_i,
    output logic                     blocked_o,
    output logic                     full_o,
    input  logic                     issue_i,
    // a request held for its id is issued by id once the id has drained
    input  logic                     claim_i,
    input  logic    [S_AXI_ID_W-1:0] claim_id_i,
    input  target_t                  claim_target_i,
    input  logic                     retire_i,
    input  logic    [S_AXI_ID_W-1:0] retire_id_i,
    input  target_t                  retire_target_i,
    output logic                     drained_o
);

  localparam int unsigned IDS = 2 ** S_AXI_ID_W;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  logic [COUNT_W-1:0] count_q[IDS];
  target_t target_q[IDS];
  logic [COUNT_W-1:0] check_count;
  target_t check_target;
  logic [COUNT_W-1:0] retire_count;
  logic [COUNT_W-1:0] issue_next;
  logic [COUNT_W-1:0] retire_next;

  assign check_count = count_q[check_id_i];
  assign check_target = target_q[check_id_i];
  assign retire_count = count_q[retire_id_i];

  // an id answered by one target may not be sent to another until it drains
  assign full_o = check_count == COUNT_MAX;
  assign blocked_o = ((check_count != '0) && (check_target != check_target_i)) || full_o;

  // an issue and a retire on one id cancel
  assign issue_next = (retire_i && (retire_id_i == check_id_i)) ? check_count :
      check_count + COUNT_W'(1);
  assign retire_next = retire_count - COUNT_W'(1);
  assign drained_o = retire_i && (retire_count == COUNT_W'(1)) &&
      !(issue_i && (check_id_i == retire_id_i));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        count_q[id]  <= '0;
        target_q[id] <= '0;
      end
    end else begin
      for (int unsigned id = 0; id < IDS; id++) begin
        if (issue_i && (check_id_i == S_AXI_ID_W'(id))) begin
          count_q[id]  <= issue_next;
          target_q[id] <= check_target_i;
        end else if (claim_i && (claim_id_i == S_AXI_ID_W'(id))) begin
          count_q[id]  <= COUNT_W'(1);
          target_q[id] <= claim_target_i;
        end else if (retire_i && (retire_id_i == S_AXI_ID_W'(id))) begin
          count_q[id] <= retire_next;
        end
      end
    end
  end

  `ONX_ASSERT(issue_allowed_a, clk_i, rst_ni, issue_i |-> !blocked_o)
  `ONX_ASSERT(claim_drained_a, clk_i, rst_ni,
              claim_i |-> (count_q[claim_id_i] == '0) && !(retire_i && (retire_id_i == claim_id_i)) &&
              !(issue_i && (check_id_i == claim_id_i)))
  `ONX_ASSERT(retire_owed_a, clk_i, rst_ni, retire_i |-> retire_count != '0)
  // responses of one id come only from the target its requests went to, which keeps them in order
  `ONX_ASSERT(same_id_order_a, clk_i, rst_ni, retire_i |-> target_q[retire_id_i] == retire_target_i)

endmodule
