// DMA write engine proof harness

module wf_rdr_dma_wr_formal (
    input wire        clk,
    input wire        pow_try,
    input wire [31:0] pow_addr_in,
    input wire [ 7:0] pow_beats_in,
    input wire        pow_data_try,
    input wire        ang_try,
    input wire [31:0] ang_addr_in,
    input wire        seq_try,
    input wire [31:0] seq_addr_in,
    input wire        seq_data_try,
    input wire        aw_ready,
    input wire        w_ready,
    input wire        b_try
);

  localparam [1:0] SRC_POW = 2'd0;
  localparam [1:0] SRC_ANG = 2'd1;
  localparam [1:0] SRC_SEQ = 2'd2;

  // Start in reset, then run without flush or clear
  reg formal_init = 1'b1;
  always @(posedge clk) formal_init <= 1'b0;
  wire rst_n = !formal_init;

  // Hold each source's command until it is taken. The power and sequencer ports give at most
  // two commands each and the angle port ten one-beat records, enough to fill 8 outstanding
  // bursts. Map rows have at most 40 beats, and addresses stay in the low 16 KiB, which
  // still crosses page boundaries, so the solver finishes.
  reg pow_valid;
  reg [31:0] pow_addr;
  reg [7:0] pow_beats;
  reg ang_valid;
  reg [31:0] ang_addr;
  reg seq_valid;
  reg [31:0] seq_addr;
  reg [1:0] pow_count;
  reg [3:0] ang_count;
  reg [1:0] seq_count;
  wire pow_ready;
  wire ang_ready;
  wire seq_ready;
  wire pow_fire = pow_valid && pow_ready;
  wire ang_fire = ang_valid && ang_ready;
  wire seq_fire = seq_valid && seq_ready;
  wire cmd_fire = pow_fire || ang_fire || seq_fire;
  wire pow_room = (pow_count != 2'd2);
  wire ang_room = (ang_count != 4'd10);
  wire seq_room = (seq_count != 2'd2);

  always @(*) assume (pow_beats_in != 8'd0 && pow_beats_in <= 8'd40);

  always @(posedge clk) begin
    if (!rst_n) begin
      pow_valid <= 1'b0;
      ang_valid <= 1'b0;
      seq_valid <= 1'b0;
      pow_count <= 2'd0;
      ang_count <= 4'd0;
      seq_count <= 2'd0;
    end else begin
      if (!pow_valid || pow_ready) begin
        pow_valid <= pow_try && pow_room;
        pow_count <= pow_count + (pow_try && pow_room);
      end
      if (!ang_valid || ang_ready) begin
        ang_valid <= ang_try && ang_room;
        ang_count <= ang_count + (ang_try && ang_room);
      end
      if (!seq_valid || seq_ready) begin
        seq_valid <= seq_try && seq_room;
        seq_count <= seq_count + (seq_try && seq_room);
      end
    end
    if (!pow_valid || pow_ready) begin
      pow_addr  <= {18'd0, pow_addr_in[13:3], 3'd0};
      pow_beats <= pow_beats_in;
    end
    if (!ang_valid || ang_ready) ang_addr <= {18'd0, ang_addr_in[13:3], 3'd0};
    if (!seq_valid || seq_ready) seq_addr <= {18'd0, seq_addr_in[13:3], 3'd0};
  end

  // Number the data of each source in the order the engine takes it
  reg [7:0] pow_taken;
  reg [7:0] ang_taken;
  reg [7:0] seq_taken;
  wire pow_data_ready;
  wire seq_data_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      pow_taken <= 8'd0;
      ang_taken <= 8'd0;
      seq_taken <= 8'd0;
    end else begin
      if (pow_data_try && pow_data_ready) pow_taken <= pow_taken + 8'd1;
      if (ang_fire) ang_taken <= ang_taken + 8'd1;
      if (seq_data_try && seq_data_ready) seq_taken <= seq_taken + 8'd1;
    end
  end

  // AXI write slave: a response for every burst whose last beat has arrived, in order
  wire [31:0] awaddr;
  wire [7:0] awlen;
  wire awvalid;
  wire [63:0] wdata;
  wire wlast;
  wire wvalid;
  wire bready;
  reg [3:0] bursts_written;
  wire w_fire = wvalid && w_ready;
  wire bvalid = b_try && (bursts_written != 4'd0);
  wire b_fire = bvalid && bready;

  always @(posedge clk) begin
    if (!rst_n) bursts_written <= 4'd0;
    else bursts_written <= bursts_written + (w_fire && wlast) - b_fire;
  end

  wire dma_wr_idle;

  /* verilator lint_off PINCONNECTEMPTY */
  wf_rdr_dma_wr u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .seq_clear          (1'b0),
      .seq_dma_flush      (1'b0),
      .pow_wr_valid       (pow_valid),
      .dma_pow_wr_ready   (pow_ready),
      .pow_wr_addr        (pow_addr),
      .pow_wr_beats       (pow_beats),
      .pow_wdata_valid    (pow_data_try),
      .dma_pow_wdata_ready(pow_data_ready),
      .pow_wdata          ({SRC_POW, 54'd0, pow_taken}),
      .ang_wr_valid       (ang_valid),
      .dma_ang_wr_ready   (ang_ready),
      .ang_wr_addr        (ang_addr),
      .ang_wdata          ({SRC_ANG, 54'd0, ang_taken}),
      .seq_wr_valid       (seq_valid),
      .dma_seq_wr_ready   (seq_ready),
      .seq_wr_addr        (seq_addr),
      .seq_wdata_valid    (seq_data_try),
      .dma_seq_wdata_ready(seq_data_ready),
      .seq_wdata          ({SRC_SEQ, 54'd0, seq_taken}),
      .dma_wr_idle        (dma_wr_idle),
      .dma_wr_err         (),
      .awaddr             (awaddr),
      .awlen              (awlen),
      .awvalid            (awvalid),
      .awready            (aw_ready),
      .wdata              (wdata),
      .wlast              (wlast),
      .wvalid             (wvalid),
      .wready             (w_ready),
      .bresp              (2'b00),
      .bvalid             (bvalid),
      .bready             (bready)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  wf_rdr_dma_wr_props u_props (
      .clk        (clk),
      .rst_n      (rst_n),
      .cmd_fire   (cmd_fire),
      .cmd_src    (pow_fire ? SRC_POW : (ang_fire ? SRC_ANG : SRC_SEQ)),
      .cmd_addr   (pow_fire ? pow_addr : (ang_fire ? ang_addr : seq_addr)),
      .cmd_beats  (pow_fire ? pow_beats : (ang_fire ? 8'd1 : 8'd4)),
      .held_beat  (u_dut.fill_beat),
      .awaddr     (awaddr),
      .awlen      (awlen),
      .awvalid    (awvalid),
      .awready    (aw_ready),
      .wdata      (wdata),
      .wlast      (wlast),
      .wvalid     (wvalid),
      .wready     (w_ready),
      .bvalid     (bvalid),
      .bready     (bready),
      .dma_wr_idle(dma_wr_idle)
  );

endmodule
