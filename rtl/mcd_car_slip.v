module mcd_car_slip (
    slip_lock,
    slip_close,
    slip_clear,
    slip_sum_c,
    slip_sum_s,
    slip_oct,
    slip_valid,
    slip_turn,
    slip_run,
    slip_sign,
    slip_since,
    slip_oct_new,
    slip_valid_new,
    slip_turn_new,
    slip_run_new,
    slip_sign_new,
    slip_since_new,
    slip_flag,
    slip_drop
);

  `include "mcd_car_defs.vh"

  input wire slip_lock;
  input wire slip_close;
  input wire slip_clear;
  input signed [CAR_SHORT_W-1:0] slip_sum_c;
  input signed [CAR_SHORT_W-1:0] slip_sum_s;
  input wire [CAR_OCT_W-1:0] slip_oct;
  input wire slip_valid;
  input signed [CAR_TURN_W-1:0] slip_turn;
  input wire [CAR_RUN_W-1:0] slip_run;
  input wire slip_sign;
  input wire [CAR_SINCE_W-1:0] slip_since;
  output reg [CAR_OCT_W-1:0] slip_oct_new;
  output reg slip_valid_new;
  output reg signed [CAR_TURN_W-1:0] slip_turn_new;
  output reg [CAR_RUN_W-1:0] slip_run_new;
  output reg slip_sign_new;
  output reg [CAR_SINCE_W-1:0] slip_since_new;
  output reg slip_flag;
  output reg slip_drop;

  localparam integer CMP_W = CAR_SHORT_W + CAR_TAN_SHIFT;
  localparam signed [CAR_TURN_W-1:0] TURN_UP = CAR_TURN_SLIP[CAR_TURN_W-1:0];
  localparam signed [CAR_TURN_W-1:0] TURN_DOWN = -TURN_UP;

  // octant of the short-window phasor, 53/128 for tan(22.5 deg)
  wire [CAR_SHORT_W-1:0] slip_abs_c = slip_sum_c[CAR_SHORT_W-1] ? -slip_sum_c : slip_sum_c;
  wire [CAR_SHORT_W-1:0] slip_abs_s = slip_sum_s[CAR_SHORT_W-1] ? -slip_sum_s : slip_sum_s;
  wire [CMP_W-1:0] slip_wide_c = {{CAR_TAN_SHIFT{1'b0}}, slip_abs_c};
  wire [CMP_W-1:0] slip_wide_s = {{CAR_TAN_SHIFT{1'b0}}, slip_abs_s};
  wire [CMP_W-1:0] slip_tan_c = ((slip_wide_c << 5) + (slip_wide_c << 4)) +
      ((slip_wide_c << 2) + slip_wide_c);
  wire [CMP_W-1:0] slip_tan_s = ((slip_wide_s << 5) + (slip_wide_s << 4)) +
      ((slip_wide_s << 2) + slip_wide_s);
  wire slip_near_c = (slip_wide_s << CAR_TAN_SHIFT) <= slip_tan_c;
  wire slip_near_s = (slip_wide_c << CAR_TAN_SHIFT) <= slip_tan_s;
  wire slip_neg_c = slip_sum_c[CAR_SHORT_W-1];
  wire slip_neg_s = slip_sum_s[CAR_SHORT_W-1];
  reg [CAR_OCT_W-1:0] slip_octant;

  always @(*) begin
    if (slip_near_c) begin
      slip_octant = slip_neg_c ? 3'd4 : 3'd0;
    end else if (slip_near_s) begin
      slip_octant = slip_neg_s ? 3'd6 : 3'd2;
    end else begin
      slip_octant = {slip_neg_s, slip_neg_c ^ slip_neg_s, 1'b1};
    end
  end

  // unwrap, skipping small phasors and half-cycle moves
  wire [CAR_SHORT_W:0] slip_size = {1'b0, slip_abs_c} + {1'b0, slip_abs_s};
  // a window counts only while the long windows show the carrier
  wire slip_big = slip_clear && (slip_size >= CAR_OCT_MIN[CAR_SHORT_W:0]);
  wire [CAR_OCT_W-1:0] slip_step = slip_octant - slip_oct;
  wire slip_half = slip_step == 3'd4;
  wire signed [CAR_TURN_W-1:0] slip_step_ext = {
    {(CAR_TURN_W - CAR_OCT_W) {slip_step[CAR_OCT_W-1]}}, slip_step
  };
  wire slip_move = slip_big && slip_valid && !slip_half;

  // the first window places the turn at its own octant, measured from the decisions
  wire slip_first = slip_big && !slip_valid;
  wire signed [CAR_TURN_W-1:0] slip_octant_ext = {
    {(CAR_TURN_W - CAR_OCT_W) {slip_octant[CAR_OCT_W-1]}}, slip_octant
  };
  wire signed [CAR_TURN_W-1:0] slip_pos = slip_first ? slip_octant_ext :
      slip_move ? slip_turn + slip_step_ext : slip_turn;
  wire slip_up = slip_pos >= TURN_UP;
  wire slip_down = slip_pos <= TURN_DOWN;

  // run of one sign
  wire slip_cont = (slip_run != {CAR_RUN_W{1'b0}}) && (slip_sign == slip_down) &&
      (slip_since != {CAR_SINCE_W{1'b1}});
  wire [CAR_RUN_W-1:0] slip_run_next = slip_cont ? slip_run + 1'b1 : {{(CAR_RUN_W - 1) {1'b0}}, 1'b1};

  always @(*) begin
    slip_oct_new = slip_oct;
    slip_valid_new = slip_valid;
    slip_turn_new = slip_turn;
    slip_run_new = slip_run;
    slip_sign_new = slip_sign;
    slip_since_new = slip_since;
    slip_flag = 1'b0;
    slip_drop = 1'b0;
    if (!slip_lock) begin
      slip_oct_new   = {CAR_OCT_W{1'b0}};
      slip_valid_new = 1'b0;
      slip_turn_new  = {CAR_TURN_W{1'b0}};
      slip_run_new   = {CAR_RUN_W{1'b0}};
      slip_sign_new  = 1'b0;
      slip_since_new = {CAR_SINCE_W{1'b1}};
    end else if (slip_close) begin
      if (slip_big && (!slip_valid || !slip_half)) begin
        slip_oct_new   = slip_octant;
        slip_valid_new = 1'b1;
      end
      if (slip_up || slip_down) begin
        slip_flag = 1'b1;
        slip_turn_new = slip_up ? slip_pos - 5'sd8 : slip_pos + 5'sd8;
        slip_run_new = slip_run_next;
        slip_sign_new = slip_down;
        slip_since_new = {CAR_SINCE_W{1'b0}};
        slip_drop = slip_run_next == CAR_RUN_DROP[CAR_RUN_W-1:0];
      end else begin
        slip_turn_new = slip_pos;
        if (slip_since != {CAR_SINCE_W{1'b1}}) begin
          slip_since_new = slip_since + 1'b1;
        end
      end
    end
  end

endmodule
