// Coefficient generator and bank swap control.
module pdsp_cdc_coef
  import pdsp_pkg::*;
  import pdsp_cdc_pkg::*;
#(
    parameter int PAR    = 64,
    parameter int POINTS = 1024
) (
    input logic i_clk,
    input logic i_rst_n,
    input disp_t i_target,
    input disp_t i_mask,  // dispersion whose group delay sets the taper
    input carrier_t i_carrier,  // bin on which the response is centred
    input logic signed [PHASE_W-1:0] i_trim,  // added linear phase, 2^-32 turn per bin
    input logic i_boundary,  // last slot of a block at the bin product
    output logic [2*COEF_LANES-1:0] o_wr_valid,
    output logic o_wr_bank,
    output logic [2*COEF_LANES-1:0][$clog2(POINTS/PAR)-1:0] o_wr_word,
    output logic [2*COEF_LANES-1:0][$clog2(PAR)-1:0] o_wr_lane,
    output coef_t [2*COEF_LANES-1:0] o_wr_data,
    output logic o_bank,
    output logic o_bank_valid,
    output logic o_swap,
    output disp_t o_active_disp,
    output disp_t o_active_mask,
    output carrier_t o_active_carrier,
    output logic signed [PHASE_W-1:0] o_active_trim,
    output logic o_target_active  // the bank in use has the target values
);

  localparam int WRITERS = 2 * COEF_LANES;

  // CONTROL AND START VALUES
  logic load;
  logic issue;
  logic [WRITERS-1:0][PHASE_W-1:0] theta_start;
  logic [WRITERS-1:0][PHASE_W-1:0] delta_start;
  logic [WRITERS-1:0][GROUP_W-1:0] group_start;
  logic [PHASE_W-1:0] delta_step;
  logic signed [GROUP_W-1:0] group_up_step;
  logic signed [GROUP_W-1:0] group_down_step;
  logic wr_valid;

  pdsp_cdc_coef_control #(
      .PAR   (PAR),
      .POINTS(POINTS)
  ) u_control (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_target         (i_target),
      .i_mask           (i_mask),
      .i_carrier        (i_carrier),
      .i_trim           (i_trim),
      .i_boundary       (i_boundary),
      .o_load           (load),
      .o_issue          (issue),
      .o_theta_start    (theta_start),
      .o_delta_start    (delta_start),
      .o_group_start    (group_start),
      .o_delta_step     (delta_step),
      .o_group_up_step  (group_up_step),
      .o_group_down_step(group_down_step),
      .o_wr_valid       (wr_valid),
      .o_wr_bank        (o_wr_bank),
      .o_wr_word        (o_wr_word),
      .o_wr_lane        (o_wr_lane),
      .o_bank           (o_bank),
      .o_bank_valid     (o_bank_valid),
      .o_swap           (o_swap),
      .o_active_disp    (o_active_disp),
      .o_active_mask    (o_active_mask),
      .o_active_carrier (o_active_carrier),
      .o_active_trim    (o_active_trim),
      .o_target_active  (o_target_active)
  );

  assign o_wr_valid = {WRITERS{wr_valid}};

  // WRITERS
  // Every writer is the same module, so that one layout run covers all eight.
  for (genvar w = 0; w < WRITERS; w++) begin : g_writer
    pdsp_cdc_coef_writer u_writer (
        .i_clk        (i_clk),
        .i_load       (load),
        .i_issue      (issue),
        .i_theta_start(theta_start[w]),
        .i_delta_start(delta_start[w]),
        .i_group_start(group_start[w]),
        .i_delta_step (delta_step),
        .i_group_step (w < COEF_LANES ? group_up_step : group_down_step),
        .o_coef       (o_wr_data[w])
    );
  end

endmodule
