// FFT feedback delay line

module wf_rdr_fft_delay (
    clk,
    rst_n,
    clear,
    advance,
    wr_valid,
    wr_data,
    rd_valid,
    rd_data
);

  parameter integer LENGTH = 1;
  parameter integer WIDTH = 32;

  // The last element is the output register, so the array holds LENGTH - 1 entries
  localparam integer DEPTH = (LENGTH > 1) ? LENGTH - 1 : 1;
  localparam integer PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam integer LAST_INDEX = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST_INDEX[PTR_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire advance;
  input wire wr_valid;
  input wire [WIDTH-1:0] wr_data;
  output reg rd_valid;
  output reg [WIDTH-1:0] rd_data;

  generate
    if (LENGTH == 1) begin : g_register

      // Hold one sample
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_valid <= 1'b0;
        end else if (clear) begin
          rd_valid <= 1'b0;
        end else if (advance) begin
          rd_valid <= wr_valid;
        end
      end

      always @(posedge clk) begin
        if (advance) rd_data <= wr_data;
      end

    end else begin : g_array

      reg [PTR_W-1:0] delay_ptr;
      reg [DEPTH-1:0] delay_valid;
      reg [WIDTH-1:0] delay_mem[0:DEPTH-1];

      // Step the pointer around the array
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay_ptr <= {PTR_W{1'b0}};
        end else if (clear) begin
          delay_ptr <= {PTR_W{1'b0}};
        end else if (advance) begin
          delay_ptr <= (delay_ptr == PTR_LAST) ? {PTR_W{1'b0}} : delay_ptr + 1'b1;
        end
      end

      // Track which entries hold samples
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          delay_valid <= {DEPTH{1'b0}};
          rd_valid <= 1'b0;
        end else if (clear) begin
          delay_valid <= {DEPTH{1'b0}};
          rd_valid <= 1'b0;
        end else if (advance) begin
          delay_valid[delay_ptr] <= wr_valid;
          rd_valid <= delay_valid[delay_ptr];
        end
      end

      // Read the oldest entry, then write over it unless a gap arrives
      always @(posedge clk) begin
        if (advance) rd_data <= delay_mem[delay_ptr];
        if (advance && wr_valid) delay_mem[delay_ptr] <= wr_data;
      end

    end
  endgenerate

endmodule
