// Radar DMA write engine checker

module wf_rdr_dma_wr_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_clear,
    input logic        seq_dma_flush,
    input logic        pow_accept,
    input logic        ang_accept,
    input logic        seq_accept,
    input logic [31:0] pow_wr_addr,
    input logic [ 7:0] pow_wr_beats,
    input logic [31:0] ang_wr_addr,
    input logic [63:0] ang_wdata,
    input logic [31:0] seq_wr_addr,
    input logic        pow_wdata_valid,
    input logic        dma_pow_wdata_ready,
    input logic [63:0] pow_wdata,
    input logic        seq_wdata_valid,
    input logic        dma_seq_wdata_ready,
    input logic [63:0] seq_wdata,
    input logic        fill_beat,
    input logic        dma_wr_idle,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic        bvalid,
    input logic        bready
);

  localparam logic [1:0] SRC_POW = 2'd0;
  localparam logic [1:0] SRC_ANG = 2'd1;
  localparam logic [1:0] SRC_SEQ = 2'd2;
  localparam logic [7:0] STAT_BEATS = 8'd4;

  typedef struct packed {
    logic [31:0] addr;
    logic [7:0]  beats;
    logic [1:0]  src;
    logic [63:0] data;
  } command_t;

  // Note a reset since the last edge, because the gated clock may not tick while rst_n is low
  logic rst_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 1'b1;
    else rst_seen <= 1'b0;
  end

  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire b_fire = bvalid && bready;
  wire drop = seq_clear || seq_dma_flush;

  // Follow commands to their bursts and beats, and each source's data in the order it is
  // taken. Heads are copied for the assertions as in the read checker.
  command_t aw_queue[$];
  command_t w_queue[$];
  logic [63:0] pow_data[$];
  logic [63:0] seq_data[$];
  int len_queue[$];
  int aw_done;
  int w_done;
  int w_beat;
  int held;
  int addressed;
  int outstanding;
  logic aw_have;
  logic [31:0] aw_addr;
  int aw_left;
  logic w_have;
  logic w_data_have;
  logic [63:0] w_data;
  logic len_have;
  int w_len;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_queue.delete();
      w_queue.delete();
      pow_data.delete();
      seq_data.delete();
      len_queue.delete();
      aw_done = 0;
      w_done = 0;
      w_beat = 0;
      held = 0;
      addressed = 0;
      outstanding = 0;
    end else begin
      outstanding = outstanding + int'(aw_fire) - int'(b_fire);
      if (drop) begin
        aw_queue.delete();
        w_queue.delete();
        pow_data.delete();
        seq_data.delete();
        len_queue.delete();
        aw_done = 0;
        w_done = 0;
        w_beat = 0;
        held = 0;
        addressed = 0;
      end else begin
        if (aw_fire) begin
          len_queue.push_back(int'(awlen));
          addressed += int'(awlen) + 1;
          if (aw_queue.size() != 0) begin
            aw_done += int'(awlen) + 1;
            if (aw_done >= int'(aw_queue[0].beats)) begin
              void'(aw_queue.pop_front());
              aw_done = 0;
            end
          end
        end
        if (w_fire && w_queue.size() != 0) begin
          case (w_queue[0].src)
            SRC_POW: if (pow_data.size() != 0) void'(pow_data.pop_front());
            SRC_SEQ: if (seq_data.size() != 0) void'(seq_data.pop_front());
            default: ;
          endcase
          w_done++;
          if (w_done >= int'(w_queue[0].beats)) begin
            void'(w_queue.pop_front());
            w_done = 0;
          end
        end
        if (w_fire) begin
          w_beat++;
          if (wlast) begin
            w_beat = 0;
            if (len_queue.size() != 0) void'(len_queue.pop_front());
          end
        end
        if (fill_beat) held++;
        if (pow_wdata_valid && dma_pow_wdata_ready) pow_data.push_back(pow_wdata);
        if (seq_wdata_valid && dma_seq_wdata_ready) seq_data.push_back(seq_wdata);
        if (pow_accept) begin
          aw_queue.push_back({pow_wr_addr, pow_wr_beats, SRC_POW, 64'd0});
          w_queue.push_back({pow_wr_addr, pow_wr_beats, SRC_POW, 64'd0});
        end else if (ang_accept) begin
          aw_queue.push_back({ang_wr_addr, 8'd1, SRC_ANG, ang_wdata});
          w_queue.push_back({ang_wr_addr, 8'd1, SRC_ANG, ang_wdata});
        end else if (seq_accept) begin
          aw_queue.push_back({seq_wr_addr, STAT_BEATS, SRC_SEQ, 64'd0});
          w_queue.push_back({seq_wr_addr, STAT_BEATS, SRC_SEQ, 64'd0});
        end
      end
    end

    // Copy the heads
    aw_have = aw_queue.size() != 0;
    aw_addr = aw_have ? aw_queue[0].addr + 32'(aw_done) * 8 : '0;
    aw_left = aw_have ? int'(aw_queue[0].beats) - aw_done : 0;
    w_have = w_queue.size() != 0;
    w_data_have = 1'b0;
    w_data = '0;
    if (w_have) begin
      case (w_queue[0].src)
        SRC_POW: begin
          w_data_have = pow_data.size() != 0;
          if (w_data_have) w_data = pow_data[0];
        end
        SRC_SEQ: begin
          w_data_have = seq_data.size() != 0;
          if (w_data_have) w_data = seq_data[0];
        end
        default: begin
          w_data_have = 1'b1;
          w_data = w_queue[0].data;
        end
      endcase
    end
    len_have = len_queue.size() != 0;
    w_len = len_have ? len_queue[0] : 0;
  end

  // Bursts of at most 16 beats inside one 4 KiB page, each addressed only once all its
  // beats are held in the engine
  a_burst_len :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) aw_fire |-> awlen <= 8'd15)
  else $error("wf_rdr_dma_wr_chk: AW of %0d beats", awlen + 1);

  a_burst_page :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      aw_fire |-> {1'b0, awaddr[11:3]} + {2'b00, awlen} <= 10'd511)
  else $error("wf_rdr_dma_wr_chk: AW at %08h of %0d beats crosses 4 KiB", awaddr, awlen + 1);

  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      aw_fire |-> addressed + int'(awlen) + 1 <= held)
  else $error("wf_rdr_dma_wr_chk: AW of %0d beats with %0d of %0d beats held", awlen + 1,
              held - addressed, held);

  // Bursts follow the commands, each starting where the last ended and none past its command
  a_burst_order :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      aw_fire |-> aw_have && awaddr == aw_addr && int'(awlen) + 1 <= aw_left)
  else $error("wf_rdr_dma_wr_chk: AW at %08h len %0d, expected %08h with %0d beats left",
              awaddr, awlen, aw_addr, aw_left);

  // At most 8 write bursts outstanding
  a_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) outstanding <= 8)
  else $error("wf_rdr_dma_wr_chk: %0d write bursts outstanding", outstanding);

  // Every command's beats go out once, in command order, with WLAST closing each burst
  a_beat_order :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      w_fire |-> w_have && w_data_have && wdata == w_data)
  else $error("wf_rdr_dma_wr_chk: W beat %016h, expected %016h", wdata, w_data);

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      w_fire |-> len_have && wlast == (w_beat == w_len))
  else $error("wf_rdr_dma_wr_chk: WLAST %0d on beat %0d of a burst of %0d", wlast, w_beat,
              w_len + 1);

  // Idle only once every command has sent its beats and had its responses
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || drop)
      dma_wr_idle |-> !aw_have && !w_have && outstanding == 0)
  else $error("wf_rdr_dma_wr_chk: idle with work left");

endmodule

bind wf_rdr_dma_wr wf_rdr_dma_wr_chk u_wf_rdr_dma_wr_chk (.*);
