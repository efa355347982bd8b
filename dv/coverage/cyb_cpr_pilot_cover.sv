// Test plan cover points of the pilot detector

`include "cyb_assert.svh"

module cyb_cpr_pilot_cover
  import cyb_cpr_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input frame_info_t info_i,
    input settings_t   settings_i,
    input logic        lock_q,
    input logic        decide_acq_q,
    input logic        decide_slip_q,
    input logic        decide_loss_q,
    input logic        decide_first_q,
    input quad_t       decide_k_q,
    input logic        decide_restart_q,
    input logic        decide_issue_q
);

  // pilot period of a cycle whose pilots vote
  covergroup period_cg @(posedge clk_i);
    period: coverpoint settings_i.psel iff (rst_ni && info_i.votes && info_i.pilot != '0) {
      bins p28 = {PSEL_28}; bins p56 = {PSEL_56}; bins p112 = {PSEL_112}; bins p224 = {PSEL_224};
    }
  endgroup

  // lock state and the k of each declaration
  covergroup decision_cg @(posedge clk_i);
    lock_state: coverpoint lock_q iff (rst_ni) {bins unlocked = {1'b0}; bins locked = {1'b1};}
    slip_k: coverpoint decide_k_q iff (rst_ni && decide_slip_q) {
      bins k1 = {1}; bins k2 = {2}; bins k3 = {3};
    }
    acquisition_k: coverpoint decide_k_q iff (rst_ni && decide_acq_q) {
      bins k0 = {0}; bins k1 = {1}; bins k2 = {2}; bins k3 = {3};
    }
  endgroup

  period_cg   period = new();
  decision_cg decision = new();

  // lock transitions
  `CYB_COVER(first_acquisition, decide_acq_q && decide_first_q, clk_i, rst_ni)
  `CYB_COVER(relock, decide_acq_q && !decide_first_q, clk_i, rst_ni)
  `CYB_COVER(slip, decide_slip_q, clk_i, rst_ni)
  `CYB_COVER(loss_of_lock, decide_loss_q, clk_i, rst_ni)

  // correction turned back on at a frame start
  `CYB_COVER(restart, decide_restart_q, clk_i, rst_ni)
  `CYB_COVER(restart_with_declaration, decide_restart_q && decide_issue_q, clk_i, rst_ni)

endmodule

bind cyb_cpr_pilot cyb_cpr_pilot_cover u_coverage (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .info_i          (info_i),
    .settings_i      (settings_i),
    .lock_q          (lock_q),
    .decide_acq_q    (decide_acq_q),
    .decide_slip_q   (decide_slip_q),
    .decide_loss_q   (decide_loss_q),
    .decide_first_q  (decide_first_q),
    .decide_k_q      (decide_k_q),
    .decide_restart_q(decide_restart_q),
    .decide_issue_q  (decide_issue_q)
);
