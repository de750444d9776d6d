module mcd_car_quad #(
    parameter integer TAB_W = 16,
    parameter integer OUT_W = 18
) (
    quad_sel,
    quad_near,
    quad_far,
    quad_sin,
    quad_cos
);

  `include "mcd_car_defs.vh"

  input wire [CAR_QUAD_W-1:0] quad_sel;
  input wire [TAB_W-1:0] quad_near;
  input wire [TAB_W-1:0] quad_far;
  output reg [OUT_W-1:0] quad_sin;
  output reg [OUT_W-1:0] quad_cos;

  wire [OUT_W-1:0] quad_pos_near = {{(OUT_W - TAB_W) {1'b0}}, quad_near};
  wire [OUT_W-1:0] quad_pos_far = {{(OUT_W - TAB_W) {1'b0}}, quad_far};

  // quarter-wave table to the four quadrants
  always @(*) begin
    case (quad_sel)
      2'd0: begin
        quad_sin = quad_pos_near;
        quad_cos = quad_pos_far;
      end
      2'd1: begin
        quad_sin = quad_pos_far;
        quad_cos = -quad_pos_near;
      end
      2'd2: begin
        quad_sin = -quad_pos_near;
        quad_cos = -quad_pos_far;
      end
      default: begin
        quad_sin = -quad_pos_far;
        quad_cos = quad_pos_near;
      end
    endcase
  end

endmodule
