module mcd_chflt_aa #(
    parameter integer NUM_CHANNELS = 8
) (
    clk,
    rst_n,
    aa_in_vld,
    aa_in_hdr,
    aa_in_set,
    aa_in_i,
    aa_in_q,
    aa_out_vld,
    aa_out_hdr,
    aa_out_i,
    aa_out_q
);

  `include "mcd_defs.vh"
  `include "mcd_chflt_aa_coef.vh"
  `include "mcd_chflt_defs.vh"

  input wire clk;
  input wire rst_n;

  input wire aa_in_vld;
  input wire [MCD_HDR_W-1:0] aa_in_hdr;
  input wire [CHFLT_SET_W-1:0] aa_in_set;
  input wire [MCD_SW-1:0] aa_in_i;
  input wire [MCD_SW-1:0] aa_in_q;

  output reg aa_out_vld;
  output reg [MCD_HDR_W-1:0] aa_out_hdr;
  output reg [MCD_SW-1:0] aa_out_i;
  output reg [MCD_SW-1:0] aa_out_q;

  localparam integer N = NUM_CHANNELS;
  localparam integer AW = (N > 1) ? $clog2(N) : 1;
  localparam integer SW = MCD_SW;
  localparam integer PW = SW + 1;
  localparam integer FW = CHFLT_AA_FIELD_W;
  localparam integer W = CHFLT_AA_ACC_W;
  localparam integer TAPS = CHFLT_AA_TAPS;
  localparam integer PAIRS = CHFLT_AA_PAIRS;
  localparam integer LINE_W = (TAPS - 1) * 2 * SW;

  // radix-4 booth rows of pair k, ordered by row index and then by pair so
  // that rows of one weight meet in the carry-save levels
  function integer booth_rows(input integer pair);
    begin
      booth_rows = ({28'd0, CHFLT_AA_COEF_BITS[pair*4+:4]} + 1) / 2;
    end
  endfunction

  function integer row_index(input integer pair, input integer row);
    integer index;
    integer other;
    begin
      row_index = 0;
      for (index = 0; index <= row; index = index + 1) begin
        for (other = 0; other < PAIRS; other = other + 1) begin
          if ((index < row || other < pair) && booth_rows(other) > index) begin
            row_index = row_index + 1;
          end
        end
      end
    end
  endfunction

  localparam integer MAX_ROWS = (CHFLT_AA_FIELD_W + 1) / 2;
  localparam integer ROWS = row_index(0, MAX_ROWS);
  localparam integer BW = PW + 1;

  localparam integer DROP = CHFLT_AA_FRAC - CHFLT_GUARD;

  // rows keep their bits from DROP up, the set row all of them
  function [(ROWS+1)*16-1:0] row_places(input integer pairs);
    integer pair;
    integer row;
    // only the low byte of each is stored
    // verilator lint_off UNUSEDSIGNAL
    integer lsb;
    integer width;
    // verilator lint_on UNUSEDSIGNAL
    begin
      row_places = {((ROWS + 1) * 16) {1'b0}};
      for (pair = 0; pair < pairs; pair = pair + 1) begin
        for (row = 0; row < booth_rows(pair); row = row + 1) begin
          lsb = (2 * row < DROP) ? DROP : 2 * row;
          width = 2 * row + BW - lsb;
          row_places[row_index(pair, row)*16+:16] = {width[7:0], lsb[7:0]};
        end
      end
    end
  endfunction

  // booth digit of a pair's coefficient in a set, -2 to 2
  function integer booth_digit(input integer set, input integer pair, input integer row);
    integer coef_bits;
    integer position;
    integer value;
    integer bit_index;
    integer bits;
    begin
      coef_bits = {28'd0, CHFLT_AA_COEF_BITS[pair*4+:4]};
      value = {
        {17{CHFLT_AA_COEF[(set*PAIRS+pair)*FW+FW-1]}}, CHFLT_AA_COEF[(set*PAIRS+pair)*FW+:FW]
      };
      bits = 0;
      for (position = 0; position < 3; position = position + 1) begin
        bit_index = 2 * row - 1 + position;
        if (bit_index >= coef_bits) begin
          bit_index = coef_bits - 1;
        end
        if (bit_index >= 0 && ((value >>> bit_index) & 1) != 0) begin
          bits = bits + (1 << position);
        end
      end
      booth_digit = ((bits & 1) != 0 ? 1 : 0) + ((bits & 2) != 0 ? 1 : 0) -
          ((bits & 4) != 0 ? 2 : 0);
    end
  endfunction

  // the set row takes back the sign offsets of all rows, adds the one of
  // every negative digit, the mean of the bits each active row drops below
  // DROP and the rounding constant
  function [W-1:0] set_row(input integer set);
    integer pair;
    integer row;
    integer digit;
    integer place;
    reg [63:0] total;
    begin
      total = 64'd1 << (CHFLT_AA_FRAC - 1);
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin
        for (row = 0; row < booth_rows(pair); row = row + 1) begin
          digit = booth_digit(set, pair, row);
          place = 2 * row;
          total = total - (64'd1 << (BW - 1 + place));
          if (digit < 0) begin
            total = total + (64'd1 << place);
          end
          if (place < DROP && digit == 2) begin
            total = total + (64'd1 << (DROP - 1)) - (64'd1 << place);
          end else if (place < DROP && digit == -2) begin
            total = total + (64'd1 << (DROP - 1));
          end else if (place < DROP && digit != 0) begin
            total = total + (((64'd1 << DROP) - (64'd1 << place)) >> 1);
          end
        end
      end
      set_row = total[W-1:0];
    end
  endfunction

  function [8*W-1:0] set_rows(input integer sets);
    integer set;
    begin
      set_rows = {(8 * W) {1'b0}};
      for (set = 0; set < sets; set = set + 1) begin
        set_rows[set*W+:W] = set_row(set);
      end
    end
  endfunction

  // sets in which a row has a digit of one, of two or a negative digit
  function [7:0] digit_sets(input integer pair, input integer row, input integer kind);
    integer set;
    integer digit;
    begin
      digit_sets = 8'd0;
      for (set = 0; set < 8; set = set + 1) begin
        digit = booth_digit(set, pair, row);
        if ((kind == 1 && (digit == 1 || digit == -1)) || (kind == 2 && (digit == 2 || digit == -2)) ||
            (kind == 3 && digit < 0)) begin
          digit_sets[set] = 1'b1;
        end
      end
    end
  endfunction

  localparam [(ROWS+1)*16-1:0] ROW_PLACES = row_places(PAIRS);
  localparam [8*W-1:0] SET_ROWS = set_rows(8);

  function [(ROWS+1)*8-1:0] place_field(input integer high);
    integer row;
    begin
      for (row = 0; row <= ROWS; row = row + 1) begin
        place_field[row*8+:8] = ROW_PLACES[row*16+high*8+:8];
      end
    end
  endfunction

  localparam [(ROWS+1)*8-1:0] ROW_LSB = place_field(0);
  localparam [(ROWS+1)*8-1:0] ROW_W = place_field(1);

  wire [AW-1:0] aa_in_ch = aa_in_hdr[MCD_HDR_CH_LSB+:AW];

  reg aa_vld_s1;
  reg [MCD_HDR_W-1:0] aa_hdr_s1;
  reg [CHFLT_SET_W-1:0] aa_set_s1;
  reg [2*SW-1:0] aa_sample_s1;

  wire [AW-1:0] aa_ch_s1 = aa_hdr_s1[MCD_HDR_CH_LSB+:AW];
  wire aa_flush_s1 = aa_hdr_s1[MCD_HDR_FLUSH];
  wire [LINE_W-1:0] aa_line_s1;
  wire [TAPS*2*SW-1:0] aa_taps_s1 = {(aa_flush_s1 ? {LINE_W{1'b0}} : aa_line_s1), aa_sample_s1};

  // delay line context
  mcd_ram_1r1w #(
      .DW(LINE_W),
      .DEPTH(N)
  ) u_line (
      .clk(clk),
      .we(aa_vld_s1),
      .waddr(aa_ch_s1),
      .wdata(aa_taps_s1[LINE_W-1:0]),
      .re(aa_in_vld),
      .raddr(aa_in_ch),
      .rdata(aa_line_s1)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s1 <= 1'b0;
      aa_hdr_s1 <= {MCD_HDR_W{1'b0}};
      aa_set_s1 <= {CHFLT_SET_W{1'b0}};
    end else begin
      aa_vld_s1 <= aa_in_vld;
      aa_hdr_s1 <= aa_in_hdr;
      aa_set_s1 <= aa_in_set;
    end
  end

  always @(posedge clk) begin
    aa_sample_s1 <= {aa_in_q, aa_in_i};
  end

  // fold
  reg aa_vld_s2;
  reg [MCD_HDR_W-1:0] aa_hdr_s2;
  reg [CHFLT_SET_W-1:0] aa_set_s2;
  reg [PAIRS*2*PW-1:0] aa_pre_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_vld_s2 <= 1'b0;
      aa_hdr_s2 <= {MCD_HDR_W{1'b0}};
      aa_set_s2 <= {CHFLT_SET_W{1'b0}};
    end else begin
      aa_vld_s2 <= aa_vld_s1;
      aa_hdr_s2 <= aa_hdr_s1;
      aa_set_s2 <= aa_set_s1;
    end
  end

  genvar pair;
  genvar part;
  genvar row;
  generate
    for (part = 0; part < 2; part = part + 1) begin : g_fold_part
      for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_fold
        if (pair == PAIRS - 1) begin : g_centre
          wire [SW-1:0] centre = aa_taps_s1[(pair*2+part)*SW+:SW];

          always @(posedge clk) begin
            aa_pre_s2[(pair*2+part)*PW+:PW] <= {centre[SW-1], centre};
          end
        end else begin : g_pair
          wire [SW-1:0] outer = aa_taps_s1[(pair*2+part)*SW+:SW];
          wire [SW-1:0] inner = aa_taps_s1[((TAPS-1-pair)*2+part)*SW+:SW];

          always @(posedge clk) begin
            aa_pre_s2[(pair*2+part)*PW+:PW] <= {outer[SW-1], outer} + {inner[SW-1], inner};
          end
        end
      end
    end
  endgenerate

  // booth rows
  wire [(ROWS+1)*W-1:0] aa_rows_i_s2;
  wire [(ROWS+1)*W-1:0] aa_rows_q_s2;

  wire [W-1:0] aa_set_row_s2 = SET_ROWS[aa_set_s2*W+:W];

  assign aa_rows_i_s2[ROWS*W+:W] = aa_set_row_s2;
  assign aa_rows_q_s2[ROWS*W+:W] = aa_set_row_s2;

  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_booth
      wire [PW-1:0] pre_i = aa_pre_s2[(pair*2)*PW+:PW];
      wire [PW-1:0] pre_q = aa_pre_s2[(pair*2+1)*PW+:PW];

      for (row = 0; row < booth_rows(pair); row = row + 1) begin : g_row
        localparam integer INDEX = row_index(pair, row);
        localparam integer LOW = (2 * row < DROP) ? DROP - 2 * row : 0;
        localparam [7:0] ONE_SETS = digit_sets(pair, row, 1);
        localparam [7:0] TWO_SETS = digit_sets(pair, row, 2);
        localparam [7:0] NEGATIVE_SETS = digit_sets(pair, row, 3);
        wire one = ONE_SETS[aa_set_s2];
        wire two = TWO_SETS[aa_set_s2];
        wire negative = NEGATIVE_SETS[aa_set_s2];
        wire [BW-1:0] magnitude_i = two ? {pre_i, 1'b0} : (one ? {pre_i[PW-1], pre_i} : {BW{1'b0}});
        wire [BW-1:0] magnitude_q = two ? {pre_q, 1'b0} : (one ? {pre_q[PW-1], pre_q} : {BW{1'b0}});
        wire [BW-1:0] signed_i = negative ? ~magnitude_i : magnitude_i;
        wire [BW-1:0] signed_q = negative ? ~magnitude_q : magnitude_q;
        wire [BW-1:0] kept_i = ({!signed_i[BW-1], signed_i[BW-2:0]} >> LOW) << LOW;
        wire [BW-1:0] kept_q = ({!signed_q[BW-1], signed_q[BW-2:0]} >> LOW) << LOW;
        // verilator lint_off UNUSEDSIGNAL
        wire [W+BW-1:0] field_i = {{W{1'b0}}, kept_i} << (2 * row);
        wire [W+BW-1:0] field_q = {{W{1'b0}}, kept_q} << (2 * row);
        // verilator lint_on UNUSEDSIGNAL

        assign aa_rows_i_s2[INDEX*W+:W] = field_i[W-1:0];
        assign aa_rows_q_s2[INDEX*W+:W] = field_q[W-1:0];
      end
    end
  endgenerate

  // carry-save trees, registered after six levels, after the last level and
  // after the add
  wire aa_vld_s5;
  wire [MCD_HDR_W-1:0] aa_hdr_s5;
  wire [W-1:0] aa_sum_i_s5;
  wire [W-1:0] aa_sum_q_s5;
  wire aa_unused_vld_s5;
  wire [0:0] aa_unused_tag_s5;

  mcd_chflt_tree #(
      .NUM     (ROWS + 1),
      .W       (W),
      .TAG_W   (MCD_HDR_W),
      .ROW_LSB (ROW_LSB),
      .ROW_W   (ROW_W),
      .CONSTANT({W{1'b0}}),
      .SPLIT   (6),
      .SAVE_REG(1)
  ) u_tree_i (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(aa_vld_s2),
      .in_tag(aa_hdr_s2),
      .in_rows(aa_rows_i_s2),
      .out_vld(aa_vld_s5),
      .out_tag(aa_hdr_s5),
      .out_sum(aa_sum_i_s5)
  );

  mcd_chflt_tree #(
      .NUM     (ROWS + 1),
      .W       (W),
      .TAG_W   (1),
      .ROW_LSB (ROW_LSB),
      .ROW_W   (ROW_W),
      .CONSTANT({W{1'b0}}),
      .SPLIT   (6),
      .SAVE_REG(1)
  ) u_tree_q (
      .clk(clk),
      .rst_n(rst_n),
      .in_vld(1'b0),
      .in_tag(1'b0),
      .in_rows(aa_rows_q_s2),
      .out_vld(aa_unused_vld_s5),
      .out_tag(aa_unused_tag_s5),
      .out_sum(aa_sum_q_s5)
  );

  // round and saturate
  wire [SW-1:0] aa_y_i_s5;
  wire [SW-1:0] aa_y_q_s5;

  mcd_chflt_round #(
      .W(W),
      .FRAC(CHFLT_AA_FRAC),
      .OUT_W(SW)
  ) u_round_i (
      .sum(aa_sum_i_s5),
      .y  (aa_y_i_s5)
  );

  mcd_chflt_round #(
      .W(W),
      .FRAC(CHFLT_AA_FRAC),
      .OUT_W(SW)
  ) u_round_q (
      .sum(aa_sum_q_s5),
      .y  (aa_y_q_s5)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aa_out_vld <= 1'b0;
      aa_out_hdr <= {MCD_HDR_W{1'b0}};
    end else begin
      aa_out_vld <= aa_vld_s5;
      aa_out_hdr <= aa_hdr_s5;
    end
  end

  always @(posedge clk) begin
    aa_out_i <= aa_y_i_s5;
    aa_out_q <= aa_y_q_s5;
  end

endmodule
