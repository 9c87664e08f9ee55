// Radar descriptor check

module wf_rdr_seq_check (
    input  wire [639:0] desc,
    output reg  [  7:0] check_code,
    output reg  [  7:0] check_field
);

  // Shared tables define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_desc.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIZE_W = 20;

  // Extract fields
  wire [3:0] log2n = `RDR_DESC_FIELD(desc, RDR_W_SHAPE, RDR_SHAPE_LOG2N_LSB, 4);
  wire [3:0] log2d = `RDR_DESC_FIELD(desc, RDR_W_SHAPE, RDR_SHAPE_LOG2D_LSB, 4);
  wire [2:0] chans = `RDR_DESC_FIELD(desc, RDR_W_SHAPE, RDR_SHAPE_C_LSB, RDR_SHAPE_C_W);
  wire [3:0] log2rb = `RDR_DESC_FIELD(desc, RDR_W_SHAPE, RDR_SHAPE_LOG2RB_LSB, 4);
  wire cplx = `RDR_DESC_BIT(desc, RDR_W_SHAPE, RDR_SHAPE_CPLX_BIT);
  wire [2:0] log2na = `RDR_DESC_FIELD(desc, RDR_W_SHAPE, RDR_SHAPE_LOG2NA_LSB, RDR_SHAPE_LOG2NA_W);
  wire [15:0] pitch = `RDR_DESC_FIELD(desc, RDR_W_MAP_CFG, RDR_MAP_PITCH_LSB, RDR_MAP_PITCH_W);
  wire [1:0] dir = `RDR_DESC_FIELD(desc, RDR_W_CFAR, RDR_CFAR_DIR_LSB, 2);
  wire [1:0] mode = `RDR_DESC_FIELD(desc, RDR_W_CFAR, RDR_CFAR_MODE_LSB, 2);
  wire [2:0] guard = `RDR_DESC_FIELD(desc, RDR_W_CFAR, RDR_CFAR_G_LSB, RDR_CFAR_G_W);
  wire [1:0] tcode = `RDR_DESC_FIELD(desc, RDR_W_CFAR, RDR_CFAR_TCODE_LSB, 2);
  wire [8:0] maxdet = `RDR_DESC_FIELD(desc, RDR_W_DET_MAX, 0, RDR_DET_MAX_W);

  // Derive sizes
  // RB x D x C above 8192 is decided from the exponent sum, because C is
  // at most 7 and a shift-and-compare would only widen the path.
  localparam [SIZE_W-1:0] ONE = {{(SIZE_W - 1) {1'b0}}, 1'b1};
  localparam integer CUBE_LOG2_INT = $clog2(RDR_CUBE_MAX);
  localparam [4:0] CUBE_LOG2 = CUBE_LOG2_INT[4:0];
  wire [4:0] cube_log2 = {1'b0, log2rb} + {1'b0, log2d};
  wire [SIZE_W-1:0] rb_cells = ONE << log2rb;
  wire [SIZE_W-1:0] d_cells = ONE << log2d;
  wire [7:0] na_points = {7'd0, 1'b1} << log2na;
  wire [5:0] train = 6'd2 << tcode;
  wire [6:0] half_line = {1'b0, train} + {4'd0, guard};
  wire [SIZE_W-1:0] line_min = {{(SIZE_W - 8) {1'b0}}, half_line, 1'b1};
  wire [SIZE_W-1:0] pitch_min = d_cells << 3;

  // Find the first misaligned word in table order
  wire [8:0] misaligned = {
    |`RDR_DESC_FIELD(desc, RDR_W_STAT_ADDR, 0, 3),
    |`RDR_DESC_FIELD(desc, RDR_W_DET_ADDR, 0, 3),
    |pitch[2:0],
    |`RDR_DESC_FIELD(desc, RDR_W_MAP_ADDR, 0, 3),
    |`RDR_DESC_FIELD(desc, RDR_W_DWIN_ADDR, 0, 3),
    |`RDR_DESC_FIELD(desc, RDR_W_RWIN_ADDR, 0, 3),
    |`RDR_DESC_FIELD(desc, RDR_W_CHAN_PITCH, 0, 3),
    |`RDR_DESC_FIELD(desc, RDR_W_CHIRP_PITCH, 0, 3),
    |`RDR_DESC_FIELD(desc, RDR_W_ADC_ADDR, 0, 3)
  };

  reg [7:0] align_field;

  always @(*) begin
    casez (misaligned)
      9'b????????1: align_field = 8'h00;
      9'b???????10: align_field = 8'h04;
      9'b??????100: align_field = 8'h08;
      9'b?????1000: align_field = 8'h10;
      9'b????10000: align_field = 8'h14;
      9'b???100000: align_field = 8'h1C;
      9'b??1000000: align_field = 8'h20;
      9'b?10000000: align_field = 8'h2C;
      default: align_field = 8'h34;
    endcase
  end

  // Apply rules
  wire bad_n = (log2n < 4'd3) || (log2n > 4'd8);
  wire bad_d = (log2d < 4'd3) || (log2d > 4'd6);
  wire bad_c = (chans == 3'd0) || (chans > 3'd4);
  wire bad_rb = (log2rb < 4'd3) || (cplx ? (log2rb > log2n) : ({1'b0, log2rb} + 5'd1 > {1'b0, log2n}));
  wire bad_cube = ((cube_log2 > CUBE_LOG2) && (chans != 3'd0)) ||
      ((cube_log2 == CUBE_LOG2) && (chans >= 3'd2)) ||
      ((cube_log2 == CUBE_LOG2 - 5'd1) && (chans >= 3'd3)) ||
      ((cube_log2 == CUBE_LOG2 - 5'd2) && (chans >= 3'd5));
  wire bad_map = cube_log2 > 5'd12;
  wire bad_na = (log2na < 3'd3) || (log2na > 3'd6) || (na_points < {5'd0, chans});
  wire bad_align = |misaligned;
  wire bad_pitch = {{(SIZE_W - 16) {1'b0}}, pitch} < pitch_min;
  wire bad_cfar = (dir == 2'd0) || (mode == 2'd3) || (guard > 3'd4);
  wire bad_line = (dir[0] && (rb_cells < line_min)) || (dir[1] && (d_cells < line_min));
  wire bad_det = maxdet > 9'd256;

  // Report the lowest failing code
  always @(*) begin
    check_code  = RDR_ERR_NONE;
    check_field = RDR_FIELD_NONE;
    if (bad_n) begin
      check_code  = RDR_ERR_BAD_N;
      check_field = 8'h0C;
    end else if (bad_d) begin
      check_code  = RDR_ERR_BAD_D;
      check_field = 8'h0C;
    end else if (bad_c) begin
      check_code  = RDR_ERR_BAD_C;
      check_field = 8'h0C;
    end else if (bad_rb) begin
      check_code  = RDR_ERR_BAD_RB;
      check_field = 8'h0C;
    end else if (bad_cube) begin
      check_code  = RDR_ERR_CUBE;
      check_field = 8'h0C;
    end else if (bad_map) begin
      check_code  = RDR_ERR_MAP;
      check_field = 8'h0C;
    end else if (bad_na) begin
      check_code  = RDR_ERR_BAD_NA;
      check_field = 8'h0C;
    end else if (bad_align) begin
      check_code  = RDR_ERR_ALIGN;
      check_field = align_field;
    end else if (bad_pitch) begin
      check_code  = RDR_ERR_MAP_PITCH;
      check_field = 8'h20;
    end else if (bad_cfar) begin
      check_code  = RDR_ERR_CFAR_CFG;
      check_field = 8'h28;
    end else if (bad_line) begin
      check_code  = RDR_ERR_CFAR_LINE;
      check_field = 8'h28;
    end else if (bad_det) begin
      check_code  = RDR_ERR_DET_MAX;
      check_field = 8'h30;
    end
  end

endmodule
