`include "onx_assert.svh"

module onx_ord_ob_stall
  import onx_pkg::*;
#(
    parameter int unsigned CLASSES   = 3,
    parameter int unsigned UNIT_LOG2 = STALL_UNIT_LOG2
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [       15:0] limit_i,
    input  logic [CLASSES-1:0] waiting_i,
    input  logic [CLASSES-1:0] progress_i,
    output logic               stall_o
);

  logic [CLASSES-1:0][UNIT_LOG2-1:0] prescale_q;
  logic [CLASSES-1:0] tick;
  logic [CLASSES-1:0][15:0] wait_q;
  logic [CLASSES-1:0] reached_q, fired_q;
  logic [CLASSES-1:0] fire;

  // Each head's time unit starts with its wait, so a unit is never counted for less than a whole
  // unit of waiting. The count runs on to its ceiling rather than stopping at the limit, so a limit
  // lowered below it still fires at the next unit.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prescale_q <= '0;
      wait_q <= '0;
      fired_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        if (!waiting_i[c] || progress_i[c]) begin
          prescale_q[c] <= '0;
          wait_q[c] <= '0;
          fired_q[c] <= 1'b0;
        end else begin
          prescale_q[c] <= prescale_q[c] + UNIT_LOG2'(1);
          if (tick[c] && (wait_q[c] != '1)) begin
            wait_q[c] <= wait_q[c] + 16'd1;
          end
          if (fire[c]) begin
            fired_q[c] <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      tick[c] = prescale_q[c] == '1;
    end
  end

  // The compare is registered. The count only moves on a tick, and the next tick is a unit away, so
  // the flag is current whenever it is used.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reached_q <= '0;
    end else begin
      for (int c = 0; c < CLASSES; c++) begin
        reached_q[c] <= (limit_i != '0) && ({1'b0, wait_q[c]} + 17'd1 >= {1'b0, limit_i});
      end
    end
  end

  always_comb begin
    for (int c = 0; c < CLASSES; c++) begin
      fire[c] = tick[c] && waiting_i[c] && !progress_i[c] && reached_q[c] && !fired_q[c];
    end
  end

  // a head must still be waiting a cycle after its full limit, so it has waited longer than it
  logic [CLASSES-1:0] fire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fire_q  <= '0;
      stall_o <= 1'b0;
    end else begin
      fire_q  <= fire;
      stall_o <= (fire_q & waiting_i & ~progress_i) != '0;
    end
  end

  // assertions
  for (genvar c = 0; c < CLASSES; c++) begin : gen_checks
    `ONX_ASSERT(FireOncePerWait, clk_i, rst_ni, fire[c] |=> !fire[c])
    `ONX_ASSERT(FireAtLimit, clk_i, rst_ni,
                fire[c] |-> (($past(limit_i) != '0) && (32'(wait_q[c]) + 1 >= 32'($past(limit_i)))))
  end

endmodule
