// Radar DMA checker

module wf_rdr_dma_chk (
    input logic        clk,
    input logic        rst_n,
    input logic [ 3:0] awid,
    input logic [31:0] awaddr,
    input logic [ 7:0] awlen,
    input logic [ 2:0] awsize,
    input logic [ 1:0] awburst,
    input logic        awlock,
    input logic [ 3:0] awcache,
    input logic [ 2:0] awprot,
    input logic        awvalid,
    input logic        awready,
    input logic [63:0] wdata,
    input logic [ 7:0] wstrb,
    input logic        wlast,
    input logic        wvalid,
    input logic        wready,
    input logic [ 1:0] bresp,
    input logic        bvalid,
    input logic        bready,
    input logic [ 3:0] arid,
    input logic [31:0] araddr,
    input logic [ 7:0] arlen,
    input logic [ 2:0] arsize,
    input logic [ 1:0] arburst,
    input logic        arlock,
    input logic [ 3:0] arcache,
    input logic [ 2:0] arprot,
    input logic        arvalid,
    input logic        arready,
    input logic [63:0] rdata,
    input logic [ 1:0] rresp,
    input logic        rlast,
    input logic        rvalid,
    input logic        rready,
    input logic        seq_clear,
    input logic        seq_dma_flush,
    input logic        seq_rd_valid,
    input logic        dma_rd_ready,
    input logic [31:0] seq_rd_addr,
    input logic [ 7:0] seq_rd_beats,
    input logic [ 1:0] seq_rd_dest,
    input logic        dma_rd_data_valid,
    input logic [63:0] dma_rd_data,
    input logic [ 1:0] dma_rd_data_dest,
    input logic        dma_rd_data_last,
    input logic        seq_rd_data_ready,
    input logic        win_rd_data_ready,
    input logic        dma_rd_err,
    input logic [ 1:0] dma_rd_err_dest,
    input logic        pow_wr_valid,
    input logic        dma_pow_wr_ready,
    input logic [31:0] pow_wr_addr,
    input logic [ 7:0] pow_wr_beats,
    input logic        pow_wdata_valid,
    input logic        dma_pow_wdata_ready,
    input logic [63:0] pow_wdata,
    input logic        ang_wr_valid,
    input logic        dma_ang_wr_ready,
    input logic [31:0] ang_wr_addr,
    input logic [63:0] ang_wdata,
    input logic        seq_wr_valid,
    input logic        dma_seq_wr_ready,
    input logic [31:0] seq_wr_addr,
    input logic        seq_wdata_valid,
    input logic        dma_seq_wdata_ready,
    input logic [63:0] seq_wdata,
    input logic        dma_wr_idle,
    input logic        dma_wr_err,
    input logic        dma_idle,
    input logic        dma_busy,
    input logic [ 6:0] wr_buf_level,
    input logic        rd_buf_push,
    input logic        rd_buf_ready,
    input logic        wlen_push,
    input logic        wlen_ready
);

  localparam int STAT_BEATS = 4;
  localparam logic [1:0] DEST_DESC = 2'd0;

  // Note a reset since the last edge. The unit runs on a gated clock, which may not tick
  // while rst_n is low, so disable iff alone can miss a reset between two edges.
  logic rst_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) rst_seen <= 1'b1;
    else rst_seen <= 1'b0;
  end

  wire ar_fire = arvalid && arready;
  wire aw_fire = awvalid && awready;
  wire w_fire = wvalid && wready;
  wire r_fire = rvalid && rready;
  wire b_fire = bvalid && bready;
  wire rd_take = dma_rd_data_valid &&
      ((dma_rd_data_dest == DEST_DESC) ? seq_rd_data_ready : win_rd_data_ready);

  // Hold a read beat until it is taken
  a_deliver_stable :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen || seq_dma_flush || seq_clear)
      dma_rd_data_valid && !rd_take |=> seq_dma_flush || (dma_rd_data_valid && $stable(
      {dma_rd_data, dma_rd_data_dest, dma_rd_data_last}
  )))
  else $error("wf_rdr_dma_chk: read beat changed before it was taken");

  // Fixed fields that the shared AXI checker leaves open
  a_ar_fields :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      arvalid |-> (arid == 4'd0) && (arcache == 4'b0010) && (arprot == 3'd0))
  else $error("wf_rdr_dma_chk: AR id %0h cache %b prot %b", arid, arcache, arprot);

  a_aw_fields :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      awvalid |-> (awid == 4'd0) && (awcache == 4'b0010) && (awprot == 3'd0))
  else $error("wf_rdr_dma_chk: AW id %0h cache %b prot %b", awid, awcache, awprot);

  // Start no burst and deliver no beat during a flush
  a_flush_no_ar :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) seq_dma_flush && !arvalid |=> !arvalid)
  else $error("wf_rdr_dma_chk: AR raised during a flush");

  a_flush_no_aw :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) seq_dma_flush && !awvalid |=> !awvalid)
  else $error("wf_rdr_dma_chk: AW raised during a flush");

  a_flush_no_beat :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) seq_dma_flush |-> !dma_rd_data_valid)
  else $error("wf_rdr_dma_chk: read beat delivered during a flush");

  // Never overrun the read buffer
  a_rd_buf_room :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) rd_buf_push |-> rd_buf_ready)
  else $error("wf_rdr_dma_chk: read beat pushed into a full buffer");

  // Never overrun the queue of burst lengths awaiting W beats
  a_wlen_room :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) wlen_push |-> wlen_ready)
  else $error("wf_rdr_dma_chk: W length queue overrun");

  // Report errors only for error responses outside a flush
  a_rd_err_cause :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) dma_rd_err |-> $past(
      r_fire && (rresp != 2'b00) && !seq_dma_flush
  ))
  else $error("wf_rdr_dma_chk: dma_rd_err without an error beat");

  a_rd_err_seen :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      r_fire && (rresp != 2'b00) && !seq_dma_flush |=> dma_rd_err)
  else $error("wf_rdr_dma_chk: error beat not reported");

  a_wr_err_cause :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) dma_wr_err |-> $past(
      b_fire && (bresp != 2'b00) && !seq_dma_flush
  ))
  else $error("wf_rdr_dma_chk: dma_wr_err without an error response");

  a_wr_err_seen :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen)
      b_fire && (bresp != 2'b00) && !seq_dma_flush |=> dma_wr_err)
  else $error("wf_rdr_dma_chk: error response not reported");

  // Keep the clock while anything is held
  a_busy :
  assert property (@(posedge clk) disable iff (!rst_n || rst_seen) !dma_idle |-> dma_busy)
  else $error("wf_rdr_dma_chk: work held with dma_busy low");

  // Outstanding bursts, beats owed to addressed bursts, and the scoreboards. Handshake
  // stability, burst shape, outstanding limits and WLAST are checked by wf_axi_chk, bound
  // below.
  typedef struct {
    logic [31:0] addr;
    int          beats;
    logic [1:0]  dest;
  } rd_cmd_t;

  typedef struct {
    int          src;
    logic [31:0] addr;
    int          beats;
    int          taken;
    logic [63:0] data;
  } wr_cmd_t;

  typedef struct {
    logic [31:0] addr;
    logic [63:0] data;
  } wr_beat_t;

  int          rd_outstanding;
  int          wr_outstanding;
  int          w_owed;
  int          w_beat;
  logic [31:0] w_addr;
  logic        aw_new;
  logic        aw_seen;
  logic [ 1:0] r_dest                                          [$];
  int          aw_open                                         [$];
  logic [31:0] aw_addrs                                        [$];
  rd_cmd_t     rd_issue                                        [$];
  rd_cmd_t     rd_deliver                                      [$];
  logic [63:0] rd_beats                                        [$];
  int          rd_count;
  wr_cmd_t     wr_cmds                                         [$];
  wr_beat_t    wr_beats                                        [$];
  logic        model_on;

  assign aw_new = awvalid && !aw_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_outstanding <= 0;
      wr_outstanding <= 0;
      w_owed         <= 0;
      w_beat         <= 0;
      aw_seen        <= 1'b0;
      r_dest.delete();
      aw_open.delete();
      aw_addrs.delete();
      rd_issue.delete();
      rd_deliver.delete();
      rd_beats.delete();
      rd_count <= 0;
      wr_cmds.delete();
      wr_beats.delete();
      model_on <= 1'b1;
    end else begin

      // Level rules at the port
      if (rd_outstanding != 0 && !rready)
        $error("wf_rdr_dma_chk: RREADY low with %0d reads outstanding", rd_outstanding);
      if (wr_outstanding != 0 && !bready)
        $error("wf_rdr_dma_chk: BREADY low with %0d writes outstanding", wr_outstanding);
      if (dma_idle && (rd_outstanding != 0 || wr_outstanding != 0 || arvalid || awvalid))
        $error("wf_rdr_dma_chk: dma_idle with bursts outstanding");
      if (dma_wr_idle && (wr_outstanding != 0 || awvalid || wvalid))
        $error("wf_rdr_dma_chk: dma_wr_idle with writes outstanding");

      // Count outstanding bursts
      if (ar_fire) rd_outstanding <= rd_outstanding + 1 - int'(r_fire && rlast);
      else if (r_fire && rlast) rd_outstanding <= rd_outstanding - 1;
      if (aw_fire) wr_outstanding <= wr_outstanding + 1 - int'(b_fire);
      else if (b_fire) wr_outstanding <= wr_outstanding - 1;

      // Hold the data of every presented write burst
      aw_seen <= awvalid && !awready;
      if (w_owed + (aw_new ? int'(awlen) + 1 : 0) > int'(wr_buf_level))
        $error("wf_rdr_dma_chk: AW presented with %0d beats owed and %0d held",
               w_owed + int'(awlen) + 1, wr_buf_level);
      w_owed <= w_owed + (aw_new ? int'(awlen) + 1 : 0) - int'(w_fire);

      // Compare each W beat with its source beat and address
      if (w_fire) begin
        if (aw_open.size() != 0) begin
          w_addr = aw_addrs[0] + 32'(w_beat * 8);
          if (model_on) begin
            if (wr_beats.size() == 0) begin
              $error("wf_rdr_dma_chk: W beat at %08h with no source beat", w_addr);
            end else begin
              if (wr_beats[0].addr != w_addr || wr_beats[0].data != wdata)
                $error("wf_rdr_dma_chk: W beat %08h %016h, expected %08h %016h", w_addr, wdata,
                       wr_beats[0].addr, wr_beats[0].data);
              void'(wr_beats.pop_front());
            end
          end
          if (w_beat == aw_open[0]) begin
            void'(aw_open.pop_front());
            void'(aw_addrs.pop_front());
            w_beat <= 0;
          end else begin
            w_beat <= w_beat + 1;
          end
        end
      end
      if (aw_fire) begin
        aw_open.push_back(int'(awlen));
        aw_addrs.push_back(awaddr);
      end

      // Match read bursts to their commands
      if (ar_fire && model_on) begin
        if (rd_issue.size() == 0) begin
          $error("wf_rdr_dma_chk: AR at %08h with no read command", araddr);
        end else begin
          if (araddr != rd_issue[0].addr || int'(arlen) + 1 > rd_issue[0].beats)
            $error("wf_rdr_dma_chk: AR %08h len %0d, command at %08h with %0d beats left",
                   araddr, arlen + 1, rd_issue[0].addr, rd_issue[0].beats);
          r_dest.push_back(rd_issue[0].dest);
          rd_issue[0].addr  = rd_issue[0].addr + 32'((int'(arlen) + 1) * 8);
          rd_issue[0].beats = rd_issue[0].beats - (int'(arlen) + 1);
          if (rd_issue[0].beats <= 0) void'(rd_issue.pop_front());
        end
      end
      if (r_fire && model_on) begin
        rd_beats.push_back(rdata);
        if (rlast && r_dest.size() != 0) void'(r_dest.pop_front());
      end

      // Deliver beats in command order with dest and last
      if (rd_take && model_on) begin
        if (rd_deliver.size() == 0 || rd_beats.size() == 0) begin
          $error("wf_rdr_dma_chk: read beat delivered with none expected");
        end else begin
          if (dma_rd_data != rd_beats[0]) $error("wf_rdr_dma_chk: read beat %016h, expected %016h",
                                                 dma_rd_data, rd_beats[0]);
          if (dma_rd_data_dest != rd_deliver[0].dest)
            $error("wf_rdr_dma_chk: read beat dest %0d, expected %0d", dma_rd_data_dest,
                   rd_deliver[0].dest);
          if (dma_rd_data_last != (rd_count + 1 == rd_deliver[0].beats))
            $error("wf_rdr_dma_chk: last %0d on beat %0d of %0d", dma_rd_data_last, rd_count,
                   rd_deliver[0].beats);
          void'(rd_beats.pop_front());
          if (rd_count + 1 == rd_deliver[0].beats) begin
            void'(rd_deliver.pop_front());
            rd_count <= 0;
          end else begin
            rd_count <= rd_count + 1;
          end
        end
      end
      if (seq_rd_valid && dma_rd_ready) begin
        rd_issue.push_back('{addr: seq_rd_addr, beats: int'(seq_rd_beats), dest: seq_rd_dest});
        rd_deliver.push_back('{addr: seq_rd_addr, beats: int'(seq_rd_beats), dest: seq_rd_dest});
      end

      // Queue write commands in acceptance order and their beats in fill order
      if (pow_wr_valid && dma_pow_wr_ready)
        wr_cmds.push_back('{src: 0, addr: pow_wr_addr, beats: int'(pow_wr_beats), taken: 0, data: 0});
      if (ang_wr_valid && dma_ang_wr_ready)
        wr_cmds.push_back('{src: 1, addr: ang_wr_addr, beats: 1, taken: 0, data: ang_wdata});
      if (seq_wr_valid && dma_seq_wr_ready)
        wr_cmds.push_back('{src: 2, addr: seq_wr_addr, beats: STAT_BEATS, taken: 0, data: 0});
      if (pow_wdata_valid && dma_pow_wdata_ready) take_beat(0, pow_wdata);
      if (seq_wdata_valid && dma_seq_wdata_ready) take_beat(2, seq_wdata);
      while (wr_cmds.size() != 0 && wr_cmds[0].src == 1) begin
        wr_beats.push_back('{addr: wr_cmds[0].addr, data: wr_cmds[0].data});
        void'(wr_cmds.pop_front());
      end

      // Stop the scoreboards from a flush until the clear
      if (seq_dma_flush) model_on <= 1'b0;
      if (seq_clear) begin
        model_on <= 1'b1;
        rd_issue.delete();
        rd_deliver.delete();
        rd_beats.delete();
        r_dest.delete();
        rd_count <= 0;
        wr_cmds.delete();
        wr_beats.delete();
      end
    end
  end

  // Check the error destination against the burst that failed
  logic [1:0] err_dest_expected;
  logic       err_check;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_check <= 1'b0;
      err_dest_expected <= 2'd0;
    end else begin
      err_check <= r_fire && (rresp != 2'b00) && !seq_dma_flush && model_on && r_dest.size() != 0;
      if (r_dest.size() != 0) err_dest_expected <= r_dest[0];
      if (err_check && dma_rd_err_dest != err_dest_expected)
        $error("wf_rdr_dma_chk: dma_rd_err_dest %0d, expected %0d", dma_rd_err_dest,
               err_dest_expected);
    end
  end

  // Move one source beat into the expected W order
  task automatic take_beat(input int src, input logic [63:0] data);
    if (wr_cmds.size() == 0 || wr_cmds[0].src != src) begin
      $error("wf_rdr_dma_chk: data of source %0d taken out of command order", src);
    end else begin
      wr_beats.push_back('{addr: wr_cmds[0].addr + 32'(wr_cmds[0].taken * 8), data: data});
      wr_cmds[0].taken = wr_cmds[0].taken + 1;
      if (wr_cmds[0].taken == wr_cmds[0].beats) void'(wr_cmds.pop_front());
    end
  endtask

endmodule

bind wf_rdr_dma wf_axi_chk u_wf_axi_chk (.*);

bind wf_rdr_dma wf_rdr_dma_chk u_wf_rdr_dma_chk (
    .wr_buf_level(u_wr.buf_level),
    .rd_buf_push (u_rd.r_fire && !u_rd.flush),
    .rd_buf_ready(u_rd.buf_wr_ready),
    .wlen_push   (u_wr.aw_fire),
    .wlen_ready  (u_wr.wlen_ready),
    .*
);
