// =============================================================================
// blr_power_ctrl.sv : PMU handshake and power state
// =============================================================================

`include "blr_assert.svh"

module blr_power_ctrl
  import blr_pkg::*;
(
  input  logic       clk_i,
  input  logic       rst_ni,
  input  logic       init_done_i,
  input  logic       pmu_req_i,
  input  pwr_state_e pmu_state_i,
  output logic       pmu_accept_o,
  output logic       pmu_deny_o,
  output logic       pmu_active_o,
  output pwr_state_e pwr_state_o
);

  // ===========================================================================
  // Handshake
  // ===========================================================================
  typedef enum logic [1:0] {
    HS_IDLE   = 2'd0,
    HS_ACCEPT = 2'd1,
    HS_DENY   = 2'd2
  } hs_state_e;

  hs_state_e  hs_state_d, hs_state_q;
  pwr_state_e pwr_state_d, pwr_state_q;

  // Only ON is built so far: a request for the current state is accepted and
  // every other target is denied, which keeps the slice fully powered.
  always_comb begin
    hs_state_d  = hs_state_q;
    pwr_state_d = pwr_state_q;
    unique case (hs_state_q)
      HS_IDLE: begin
        if (pmu_req_i && init_done_i) begin
          hs_state_d = (pmu_state_i == pwr_state_q) ? HS_ACCEPT : HS_DENY;
        end
      end
      HS_ACCEPT, HS_DENY: begin
        if (!pmu_req_i) begin
          hs_state_d = HS_IDLE;
        end
      end
      default: hs_state_d = HS_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hs_state_q  <= HS_IDLE;
      pwr_state_q <= PWR_ON;
    end else begin
      hs_state_q  <= hs_state_d;
      pwr_state_q <= pwr_state_d;
    end
  end

  assign pmu_accept_o = (hs_state_q == HS_ACCEPT);
  assign pmu_deny_o   = (hs_state_q == HS_DENY);
  assign pmu_active_o = 1'b0;
  assign pwr_state_o  = pwr_state_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `BLR_ASSERT(accept_deny_exclusive, !(pmu_accept_o && pmu_deny_o))
  `BLR_ASSERT(answer_held_while_req, (pmu_accept_o || pmu_deny_o) && pmu_req_i |=>
                                     $stable(pmu_accept_o) && $stable(pmu_deny_o))
  `BLR_ASSERT(state_stays_on, pwr_state_q == PWR_ON)

endmodule
