// Shared widths, stream types, configuration and status records of the receiver.
package pdsp_pkg;

  // WIDTHS
  localparam int ADC_W = 8;  // converter sample
  localparam int SAMPLE_W = 10;  // ingress, cdc and tr component
  localparam int EQ_W = 12;  // equalizer output component
  localparam int ANGLE_W = 10;  // 1,024 steps per turn
  localparam int QANGLE_W = ANGLE_W - 2;  // angle modulo pi/2
  localparam int MAG_W = 12;  // CORDIC magnitude
  localparam int FREQ_W = 16;  // frequency estimate, 65,536 steps per turn per symbol
  localparam int FREQ_FRAC_W = FREQ_W - ANGLE_W;
  localparam int LLR_W = 8;  // internal LLR
  localparam int OLLR_W = 5;  // LLR at the stream
  localparam int REL_W = 8;  // jump reliability
  localparam int TAG_W = 6;  // beat tag for equalizer feedback
  localparam int TAP_W = 16;  // equalizer tap component
  localparam int SLOT_W = 16;  // stream slot per symbol
  localparam int DISP_W = 16;  // dispersion in ps/nm
  localparam int PADDR_W = 12;
  localparam int PDATA_W = 32;

  // ANGLES
  localparam int ANGLE_PI = 1 << (ANGLE_W - 1);
  localparam int ANGLE_HALF_PI = 1 << (ANGLE_W - 2);
  localparam int ANGLE_QUARTER_PI = 1 << (ANGLE_W - 3);
  localparam int FREQ_LIMIT = (1 << (FREQ_W - 3)) - 1;  // largest |wT| inside pi/4

  // LINE FRAME
  localparam int SF_LEN = 65536;
  localparam int SF_W = 16;
  localparam int HDR_LEN = 128;
  localparam int PILOT_PERIOD = 64;
  localparam int PILOTS_PER_SF = (SF_LEN - HDR_LEN) / PILOT_PERIOD;
  localparam int PAYLOAD_PER_SF = SF_LEN - HDR_LEN - PILOTS_PER_SF;
  localparam int LFSR_W = 15;
  localparam logic [LFSR_W-1:0] SEED_X = 15'h6E01;
  localparam logic [LFSR_W-1:0] SEED_Y = 15'h5EED;

  // REGISTER FILE
  localparam int BLOCK_ID = 32'h5044_5350;  // ASCII PDSP
  localparam int BLOCK_VERSION = 32'h0001_0000;

  // BASIC TYPES
  typedef logic [ANGLE_W-1:0] angle_t;
  typedef logic [QANGLE_W-1:0] qangle_t;
  typedef logic [MAG_W-1:0] mag_t;
  typedef logic signed [FREQ_W-1:0] freq_t;
  typedef logic signed [LLR_W-1:0] llr_t;
  typedef logic signed [OLLR_W-1:0] ollr_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SF_W-1:0] sf_index_t;
  typedef logic signed [DISP_W-1:0] disp_t;
  typedef logic signed [7:0] carrier_t;  // carrier bin of the CD response

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } sample_t;

  typedef struct packed {
    logic signed [EQ_W-1:0] re;
    logic signed [EQ_W-1:0] im;
  } eq_sample_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_t;

  // Butterfly filters: out X = XX * in X + XY * in Y, out Y = YX * in X + YY * in Y
  localparam int FILTER_XX = 0;
  localparam int FILTER_XY = 1;
  localparam int FILTER_YX = 2;
  localparam int FILTER_YY = 3;

  // SYMBOL RECORDS
  // foe to cpe
  typedef struct packed {
    angle_t psi;
    mag_t   mag;
  } polar_t;

  // cpe to unwrap
  typedef struct packed {
    angle_t  psi;
    mag_t    mag;
    qangle_t phi;
  } cpe_sym_t;

  // unwrap to frame
  typedef struct packed {
    logic [1:0] dec;  // hard decision, bit 1 then bit 0
    llr_t llr0;
    llr_t llr1;
    rel_t rel;  // reliability of the jump decision into this symbol
    logic jump;  // a nonzero jump was decided into this symbol
  } soft_sym_t;

  // frame to egress
  typedef struct packed {
    llr_t llr0;
    llr_t llr1;
    logic erase;
    logic keep;   // symbol belongs to a delivered superframe
  } frame_sym_t;

  // unwrap feedback to eq and foe
  typedef struct packed {
    angle_t theta;
    logic [1:0] dec;
  } fb_sym_t;

  // Whole-symbol move of the CD response at a re-centre. It rides with the beat that
  // holds the first symbol filtered by the new response, and lane is that symbol's lane.
  // A positive move delays the response, so that many symbols arrive again.
  typedef struct packed {
    logic valid;
    logic signed [3:0] symbols;
    logic [7:0] lane;
  } move_t;

  // Side data of a beat from the equalizer onward. The step flag is raised by foe
  // for a beat whose own mean angle difference shows a step or whose estimate sits
  // at the bound, and frame erases from it until a header is found again.
  typedef struct packed {
    tag_t  tag;
    freq_t freq;  // wT applied to this beat
    logic  step;
    move_t move;
  } beat_side_t;

  // AXI4-STREAM SLOT
  localparam int SLOT_LLR0_LSB = 0;
  localparam int SLOT_LLR1_LSB = 5;
  localparam int SLOT_ERASE_BIT = 10;

  // CONFIGURATION (active set, from csr)
  typedef struct packed {
    logic [3:0] dc_shift;  // DC leak 2^-n
    logic [15:0] gain_target;  // target mean square per component
    logic [3:0] gain_shift;  // gain loop step 2^-n
    logic [3:0] iq_shift;  // orthogonalization LMS step 2^-n
    logic [3:0][8:0] skew;  // per converter lane XI, XQ, YI, YQ, signed, 1/16 sample
    logic [15:0] los_on;  // power below this asserts LOS
    logic [15:0] los_off;  // power above this clears LOS
    logic [3:0] los_window;  // window 2^n clocks
    logic freeze;  // hold DC, gain and orthogonalization
  } ingress_cfg_t;

  typedef struct packed {
    disp_t disp;  // programmed dispersion
    logic bypass;
    logic [7:0] recentre;  // carrier distance in 60 MHz bins that re-centres, 0 disables
  } cdc_cfg_t;

  typedef struct packed {
    logic [4:0]  kp_shift;
    logic [4:0]  ki_shift;
    logic [4:0]  metric_window;  // clock-tone window 2^n clocks
    logic [15:0] lock_thresh;
  } tr_cfg_t;

  typedef struct packed {
    logic [4:0] mu_cma_shift;
    logic [4:0] mu_dd_shift;
    logic [3:0] block_shift;  // update block 2^b valid beats
    logic [4:0] leak_shift;  // leakage 2^-L, 0 disables
    logic [15:0] cma_radius;  // CMA target |y|^2
    logic [15:0] tap_limit;  // divergence limit on tap energy
    logic [15:0] err_limit;  // divergence limit on error power
    logic [3:0] div_blocks;  // blocks over the limit before a restart
    logic [15:0] sing_thresh;  // |det| relative to tap energy
    logic [3:0] cma_blocks;  // CMA blocks before DD is allowed
  } eq_cfg_t;

  typedef struct packed {
    logic [3:0] m;  // gain 2^-m
    logic [3:0] m_fast;
    logic [ANGLE_W-1:0] fast_thresh;  // |<delta>| above this uses m_fast
    logic [7:0] bound_updates;  // updates at the bound before a restart
    logic [ANGLE_W-1:0] lock_on;  // mean |delta| below this locks
    logic [ANGLE_W-1:0] lock_off;  // mean |delta| above this unlocks
    logic [ANGLE_W-1:0] step_thresh;  // beat mean delta above this flags a step
    logic aposteriori;
    logic [ANGLE_W-1:0] follow_level;  // followed steps up to this leave the flag low, 0 off
  } foe_cfg_t;

  typedef struct packed {
    logic [3:0] snr_shift;  // SNR loop step 2^-n
    logic [LLR_W-1:0] llr_target;  // LLR gain against the running SNR estimate
  } unwrap_cfg_t;

  typedef struct packed {
    logic [7:0] hdr_thresh;  // header correlation threshold out of 128
    logic [3:0] miss_limit;  // missed headers before loss
    rel_t rel_thresh;  // least reliable jump must be below this to localize
    logic [3:0] erase_half;  // symbols erased each side of a localized slip
    rel_t loc_margin;  // runner-up rel over the candidate's to localize
  } frame_cfg_t;

  localparam rel_t FRAME_LOC_MARGIN = rel_t'(32);  // reset value of loc_margin
  localparam int FRAME_SHIFT_MAX = 5;  // symbols one move of the frame position takes
  localparam int FRAME_MOVE_RUN = 10;  // agreeing references that take a new position
  localparam int FRAME_DELAY_MAX = 8 + 4 * FRAME_SHIFT_MAX;  // skew and room for two moves

  typedef logic signed [3:0] frame_shift_t;
  typedef logic [4:0] frame_delay_t;  // alignment delay, 0 to FRAME_DELAY_MAX symbols

  // symbol of frame's delay line
  typedef struct packed {
    llr_t llr0;
    llr_t llr1;
    logic cut;   // inside the window of a response move
  } frame_held_t;

  // Beats from frame's alignment to its output. The delay also sets the reach of a rising
  // step mark, which must cover the 47 beats that foe takes to flag a step it follows, so
  // it never falls below 55.
  function automatic int frame_delay(input int lanes);
    int slip_delay;
    slip_delay = (lanes + HDR_LEN + PILOT_PERIOD - 2) / lanes + 6;
    return (slip_delay > 55) ? slip_delay : 55;
  endfunction

  typedef struct packed {
    logic [2:0] llr_shift;  // internal to stream LLR shift
  } egress_cfg_t;

  typedef struct packed {
    logic skip_scan;
    logic [6:0] hold;  // per stage, stops the sequencer before it
    disp_t scan_min;
    disp_t scan_max;
    logic [15:0] coarse_step;
    logic [15:0] fine_step;
    logic [15:0] settle;  // clocks after a bank swap
    logic [19:0] watchdog;  // clocks per stage
  } acq_cfg_t;

  typedef struct packed {
    logic [1:0] tap_point;  // 0 eq output, 1 cpe phase, 2 unwrap LLR, 3 frame output
    logic [1:0] trigger;  // 0 register, 1 slip, 2 erasure, 3 frame lock
    logic [4:0] accum_shift;  // EVM window 2^n beats
  } mon_cfg_t;

  typedef struct packed {
    ingress_cfg_t ingress;
    cdc_cfg_t cdc;
    tr_cfg_t tr;
    eq_cfg_t eq;
    foe_cfg_t foe;
    unwrap_cfg_t unwrap;
    frame_cfg_t frame;
    egress_cfg_t egress;
    acq_cfg_t acq;
    mon_cfg_t mon;
  } cfg_t;

  // SEQUENCER CONTROL
  typedef struct packed {
    logic tr_restart;
    logic tr_hold;  // timing loop held at the nominal ratio
    logic eq_restart;  // centre-spike taps, CMA
    logic eq_dd;  // decision-directed mode allowed
    logic eq_freeze;
    logic foe_restart;
    logic frame_restart;
    logic use_scan;  // cdc takes scan_disp, not the programmed value
    disp_t scan_disp;
    disp_t scan_mask;  // dispersion whose mask cdc applies with scan_disp
    logic carrier_start;  // pulse: cdc measures its carrier bin
  } acq_ctrl_t;

  // STATUS (live, to csr and acq)
  typedef struct packed {
    logic los;
    logic [3:0][15:0] power;  // per converter lane
  } ingress_status_t;

  typedef struct packed {
    disp_t active_disp;  // dispersion of the bank in use
    disp_t active_mask;  // dispersion of its mask
    carrier_t active_carrier;  // carrier bin of its response
    carrier_t carrier_bin;  // carrier bin the unit works towards
    logic carrier_done;  // pulse: carrier_bin updated
    logic swap;  // pulse: banks swapped at a block boundary
  } cdc_status_t;

  typedef struct packed {
    logic lock;
    logic signed [23:0] ratio_offset;  // resampling ratio less nominal, 2^-32 units
    logic [31:0] metric;  // clock-tone Frobenius norm over the window
    logic metric_valid;  // pulse
  } tr_status_t;

  typedef struct packed {
    logic dd;  // in decision-directed mode
    logic converged;
    logic diverged;  // pulse: restart taken
    logic singular;  // pulse: Y re-seeded
    logic [15:0] tap_energy;
    logic [15:0] err_power;
  } eq_status_t;

  typedef struct packed {
    freq_t freq;
    logic lock;
    logic lock_lost;  // pulse
    logic bound_restart;  // pulse
  } foe_status_t;

  typedef struct packed {logic [15:0] snr_scale;} unwrap_status_t;

  typedef struct packed {
    logic lock;
    logic lock_found;  // pulse
    logic lock_lost;  // pulse
    logic swapped;  // outputs swapped against transmit polarizations
    logic pol_same;  // pulse: both outputs carry one transmit polarization
    logic [1:0][1:0] slip;  // per polarization: slips decided in this clock, 0 to 2
    logic [1:0][1:0] erased;  // per polarization: erasures in this clock, 0 to 3
    logic [1:0][1:0] rotation;  // quadrant correction in force
    logic [1:0][4:0] skew;  // per polarization, signed symbols
  } frame_status_t;

  typedef struct packed {
    logic overflow;  // pulse: a beat was dropped
    logic cut;  // pulse: a superframe was cut by the datapath reset
    logic sf_start;  // pulse: a superframe started on the stream
  } egress_status_t;

  typedef struct packed {
    logic [2:0] stage;
    logic tracking;
    logic watchdog;  // pulse
    logic restart;  // pulse
    disp_t scan_result;
  } acq_status_t;

  typedef struct packed {
    ingress_status_t ingress;
    cdc_status_t cdc;
    tr_status_t tr;
    eq_status_t eq;
    foe_status_t foe;
    unwrap_status_t unwrap;
    frame_status_t frame;
    egress_status_t egress;
    acq_status_t acq;
  } status_t;

  typedef struct packed {
    logic [31:0] err_power;  // EVM accumulators over the window
    logic [31:0] sig_power;
    logic signed [31:0] cd_num;
    logic [31:0] cd_den;
    logic signed [31:0] dgd_num;
    logic [31:0] dgd_den;
    logic [1:0][15:0] slips;
    logic [31:0] erased;
    logic cap_done;
    logic [31:0] cap_data;
  } mon_status_t;

  // SEQUENCER STAGES
  typedef enum logic [2:0] {
    STAGE_SCAN,
    STAGE_TIMING,
    STAGE_CMA,
    STAGE_FREQ,
    STAGE_DD,
    STAGE_FRAME,
    STAGE_TRACK
  } stage_e;

  // FRAME HELPERS
  typedef enum logic [1:0] {
    SYM_HEADER,
    SYM_PILOT,
    SYM_PAYLOAD
  } sym_class_e;

  function automatic sym_class_e sym_class(input sf_index_t s);
    sym_class_e kind;
    if (s < sf_index_t'(HDR_LEN)) kind = SYM_HEADER;
    else if (s[5:0] == 6'd63) kind = SYM_PILOT;
    else kind = SYM_PAYLOAD;
    return kind;
  endfunction

  // One LFSR step, x^15 + x^14 + 1. The output bit is the old MSB.
  function automatic logic [LFSR_W-1:0] lfsr_step(input logic [LFSR_W-1:0] state);
    return {state[LFSR_W-2:0], state[14] ^ state[13]};
  endfunction

  // Known symbol bits {b1, b0}: b0 is the next output bit and b1 the one after
  function automatic logic [1:0] lfsr_symbol(input logic [LFSR_W-1:0] state);
    return {state[LFSR_W-2], state[LFSR_W-1]};
  endfunction

  function automatic logic [LFSR_W-1:0] lfsr_advance(input logic [LFSR_W-1:0] state);
    return lfsr_step(lfsr_step(state));
  endfunction

endpackage
