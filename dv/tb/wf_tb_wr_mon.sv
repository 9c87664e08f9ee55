// AXI write, read and interrupt logger with the per-layer write-once check
`timescale 1ns / 1ps

module wf_tb_wr_mon (
    input logic          clk,
    input logic          rst_n,
    input longint        cycle,
    input logic          psel,
    input logic          penable,
    input logic          pwrite,
    input logic   [11:0] paddr,
    input logic   [31:0] pwdata,
    input logic   [ 3:0] pstrb,
    input logic          pready,
    input logic          pslverr,
    input logic   [31:0] awaddr,
    input logic   [ 7:0] awlen,
    input logic          awvalid,
    input logic          awready,
    input logic   [63:0] wdata,
    input logic          wvalid,
    input logic          wready,
    input logic   [ 1:0] bresp,
    input logic          bvalid,
    input logic          bready,
    input logic   [31:0] araddr,
    input logic   [ 7:0] arlen,
    input logic          arvalid,
    input logic          arready,
    input logic   [63:0] rdata,
    input logic   [ 1:0] rresp,
    input logic          rlast,
    input logic          rvalid,
    input logic          rready,
    input logic          irq
);

  `include "wf_regs.vh"
  `include "wf_tb_desc.svh"

  localparam logic [7:0] DescriptorLen = 8'd3;
  localparam int DescriptorWords = 4;
  localparam int StatusOffsetWords = 4;
  localparam int StatusWords = 4;
  localparam longint MaxLayerWords = 64'd1 << 22;

  typedef struct {
    longint      cycle;
    logic [63:0] data;
  } beat_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
  } burst_t;

  typedef struct {
    logic [31:0] addr;
    logic [7:0]  len;
    bit          descriptor;
  } read_t;

  // One fetched descriptor and the words its layer may write once
  typedef struct {
    logic [31:0] desc;
    longint      fetched;
    bit          stored;
    longint      base;
    longint      rows;
    longint      cols;
    longint      wpp;
    longint      pitch;
    longint      pix;
    longint      expected;
    longint      outputs;
    int          status;
    int          serial;
    logic [3:0]  slots;
  } layer_t;

  int writes_fd = 0;
  int reads_fd = 0;
  int irq_fd = 0;
  int power_fd = 0;
  int trace_fd = 0;
  longint write_beats = 0;
  longint read_bursts = 0;
  longint write_bursts = 0;

  burst_t aw_q[$];
  beat_t w_q[$];
  burst_t done_q[$];
  beat_t done_beats[$][$];
  logic irq_q = 0;

  // Write-once state
  int error_count = 0;
  string first_error = "";
  longint first_cycle = 0;
  logic [31:0] job_addr = 0;
  int pushed[logic [31:0]];
  read_t rd_q[$];
  logic [63:0] desc_beats[$];
  bit desc_ok = 1;
  layer_t layers[$];
  bit layer_written[int][longint];
  int next_serial = 0;
  longint layers_fetched = 0;
  longint layers_closed = 0;
  logic [3:0] open_slots = 0;
  longint read_ended[logic [31:0]];

  function automatic void report(input string text);
    error_count++;
    if (first_error == "") begin
      first_error = $sformatf("write monitor at cycle %0d: %s", cycle, text);
      first_cycle = cycle;
    end
    $display("[%0d] wf_tb_wr_mon: ERROR %s", cycle, text);
  endfunction

  function automatic void open(input string dir);
    writes_fd = $fopen({dir, "/writes.log"}, "w");
    reads_fd = $fopen({dir, "/reads.log"}, "w");
    irq_fd = $fopen({dir, "/irq.log"}, "w");
    power_fd = $fopen({dir, "/power.log"}, "w");
    if ($test$plusargs("axi_trace")) trace_fd = $fopen({dir, "/axi.log"}, "w");
  endfunction

  function automatic void log_burst(input string resp);
    burst_t head;
    beat_t  beats[$];
    head  = done_q.pop_front();
    beats = done_beats.pop_front();
    foreach (beats[i]) begin
      if (writes_fd != 0)
        $fdisplay(
            writes_fd,
            "%0d %08h %016h %s",
            beats[i].cycle,
            head.addr + 32'(i) * 8,
            beats[i].data,
            resp
        );
      write_beats++;
    end
    write_bursts++;
  endfunction

  // Log bursts whose response never came, then forget partial ones
  function automatic void flush();
    while (done_q.size() != 0) log_burst("-");
    aw_q.delete();
    w_q.delete();
  endfunction

  function automatic void close();
    flush();
    if (writes_fd != 0) $fclose(writes_fd);
    if (reads_fd != 0) $fclose(reads_fd);
    if (irq_fd != 0) $fclose(irq_fd);
    if (power_fd != 0) $fclose(power_fd);
    if (trace_fd != 0) $fclose(trace_fd);
    trace_fd = 0;
    writes_fd = 0;
    reads_fd = 0;
    irq_fd = 0;
    power_fd = 0;
  endfunction

  // Count the read bursts at an address whose last beat has arrived
  function automatic longint read_ends(input logic [31:0] addr);
    return read_ended.exists(addr) ? read_ended[addr] : 0;
  endfunction

  // Forget every layer, as after a reset or a cleared error or abort
  function automatic void forget_layers();
    layers.delete();
    layer_written.delete();
  endfunction

  // Decode the output map of a fetched descriptor by the derived sizes of the specification
  function automatic layer_t decode(input logic [31:0] desc, input logic [63:0] words[$]);
    layer_t layer;
    desc_fields_t f;
    f = desc_fields(words[0], words[1], words[3]);
    layer.desc = desc;
    layer.fetched = cycle;
    layer.stored = !f.casout;
    layer.base = longint'(words[3][31:0]) >> 3;
    layer.rows = f.pool ? f.out_h >> 1 : f.out_h;
    layer.cols = f.pool ? f.out_w >> 1 : f.out_w;
    layer.wpp = f.out16 ? (f.out_c + 3) / 4 : (f.out_c + 7) / 8;
    layer.pitch = longint'(f.lpitch[23:12]);
    layer.pix = longint'(f.lpitch[31:24]);
    layer.expected = layer.rows * layer.cols * layer.wpp;
    layer.outputs = 0;
    layer.status = 0;
    layer.serial = next_serial++;

    // Note the slots the layer names
    layer.slots = 4'b0001 << f.ltile[17:16] | 4'b0001 << f.ltile[25:24];
    if (!f.fc && f.ltile[20]) layer.slots |= 4'b0001 << f.ltile[19:18];
    if (!f.fc && f.ltile[28]) layer.slots |= 4'b0001 << f.ltile[27:26];

    // A layer whose map cannot be laid out will fail its check and writes nothing
    if (layer.pix < layer.wpp || layer.pitch < layer.cols * layer.pix ||
        layer.expected > MaxLayerWords || layer.pix == 0 || layer.pitch == 0)
      layer.stored = 0;
    return layer;
  endfunction

  // Give the output index of a word in a layer's map, or -1
  function automatic longint output_index(input layer_t layer, input longint word);
    longint offset, y, rest, x, w;
    if (!layer.stored) return -1;
    offset = word - layer.base;
    if (offset < 0 || offset >= layer.rows * layer.pitch) return -1;
    y = offset / layer.pitch;
    rest = offset % layer.pitch;
    x = rest / layer.pix;
    w = rest % layer.pix;
    if (x >= layer.cols || w >= layer.wpp) return -1;
    return (y * layer.cols + x) * layer.wpp + w;
  endfunction

  // Open a layer for a fetched descriptor. A descriptor fetched again while its earlier layer
  // is open gets a second layer, because the same job may be queued twice.
  function automatic void open_layer(input logic [31:0] desc, input logic [63:0] words[$]);
    layers.push_back(decode(desc, words));
    layers_fetched++;
  endfunction

  // Close a layer once its status record is written, and check that every output came once
  function automatic void close_layer(input int index);
    layer_t layer;
    layer = layers[index];
    if (layer.stored && layer.outputs != layer.expected)
      report($sformatf(
             "layer at %08h wrote %0d of its %0d output words before its status record",
             layer.desc,
             layer.outputs,
             layer.expected
             ));
    if (power_fd != 0)
      $fdisplay(
          power_fd,
          "%0d %08h %0d %0d %0d",
          cycle,
          layer.desc,
          tb_top.u_dut.u_pe_array.u_pe_gate_chk.gated_cycles,
          tb_top.u_dut.u_pwr.u_pwr_sleep_chk.act_sleep_cycles,
          tb_top.u_dut.u_pwr.u_pwr_sleep_chk.wgt_sleep_cycles
      );
    layer_written.delete(layer.serial);
    layers.delete(index);
    layers_closed++;
  endfunction

  // Charge one written word to the oldest open layer that owns it and has not written it
  function automatic void charge(input longint word);
    bit seen = 0;
    foreach (layers[i]) begin
      longint index;
      longint status_index;
      status_index = word - (longint'(layers[i].desc) >> 3) - StatusOffsetWords;
      if (status_index >= 0 && status_index < StatusWords) begin
        index = -1 - status_index;
      end else begin
        index = output_index(layers[i], word);
        if (index < 0) continue;
      end
      seen = 1;
      if (layer_written.exists(layers[i].serial) && layer_written[layers[i].serial].exists(index))
        continue;
      layer_written[layers[i].serial][index] = 1;
      if (index >= 0) begin
        layers[i].outputs++;
      end else begin
        layers[i].status++;
        if (layers[i].status == StatusWords) close_layer(i);
      end
      return;
    end
    if (seen) report($sformatf("word %08h written twice in one layer", word << 3));
    else report($sformatf("word %08h written outside every open layer", word << 3));
  endfunction

  always @(negedge rst_n) begin
    flush();
    rd_q.delete();
    desc_beats.delete();
    pushed.delete();
    forget_layers();
    job_addr = 0;
  end

  wire apb_done = psel && penable && pready && !pslverr;

  always @(posedge clk) begin
    if (rst_n) begin
      // Track pushed descriptors from JOB_ADDR and JOB_PUSH writes
      if (apb_done && pwrite && paddr == REG_JOB_ADDR) begin
        for (int b = 0; b < 4; b++) if (pstrb[b]) job_addr[b*8+:8] = pwdata[b*8+:8];
        job_addr[5:0] = 0;
      end
      if (apb_done && pwrite && paddr == REG_JOB_PUSH && pstrb[0]) begin
        for (int i = 0; i < int'(pwdata[7:0]); i++) pushed[job_addr+32'(i)*64] = 1;
      end

      // Forget open layers once software clears an error or an abort
      if (apb_done && pwrite && paddr == REG_IRQ_STATUS && pstrb[0] &&
          (pwdata[IRQ_ERROR_BIT] || pwdata[IRQ_ABORT_DONE_BIT]))
        forget_layers();

      // Log read requests and note descriptor fetches
      if (arvalid && arready) begin
        if (reads_fd != 0) $fdisplay(reads_fd, "%0d %08h %0h", cycle, araddr, arlen);
        read_bursts++;
        rd_q.push_back('{araddr, arlen, pushed.exists(araddr) && arlen == DescriptorLen});
      end

      // Collect descriptor words from the read data
      if (rvalid && rready && rd_q.size() != 0) begin
        if (rd_q[0].descriptor) begin
          desc_beats.push_back(rdata);
          if (rresp != 2'b00) desc_ok = 0;
        end
        if (rlast) begin
          read_ended[rd_q[0].addr] = read_ends(rd_q[0].addr) + 1;
          if (rd_q[0].descriptor && desc_ok && desc_beats.size() == DescriptorWords)
            open_layer(rd_q[0].addr, desc_beats);
          desc_beats.delete();
          desc_ok = 1;
          void'(rd_q.pop_front());
        end
      end

      // Check every addressed word against the open layers
      if (awvalid && awready) begin
        for (int i = 0; i <= int'(awlen); i++) charge((longint'(awaddr) >> 3) + i);
      end

      // Pair write beats with their addresses
      if (awvalid && awready) aw_q.push_back('{awaddr, awlen});
      if (wvalid && wready) w_q.push_back('{cycle, wdata});
      if (aw_q.size() != 0 && w_q.size() > int'(aw_q[0].len)) begin
        beat_t beats[$];
        beats.delete();
        for (int i = 0; i <= int'(aw_q[0].len); i++) beats.push_back(w_q.pop_front());
        done_q.push_back(aw_q.pop_front());
        done_beats.push_back(beats);
      end

      // Log a burst with the response it was given
      if (bvalid && bready) begin
        if (done_q.size() != 0) log_burst($sformatf("%0d", bresp));
      end
    end

    // Trace every handshake when asked
    if (rst_n && trace_fd != 0) begin
      if (arvalid && arready) $fdisplay(trace_fd, "%0d AR %08h %0h", cycle, araddr, arlen);
      if (rvalid && rready) $fdisplay(trace_fd, "%0d R %0d", cycle, rlast);
      if (awvalid && awready) $fdisplay(trace_fd, "%0d AW %08h %0h", cycle, awaddr, awlen);
      if (wvalid && wready) $fdisplay(trace_fd, "%0d W", cycle);
      if (bvalid && bready) $fdisplay(trace_fd, "%0d B %0d", cycle, bresp);
    end

    // Publish the slots of open layers
    open_slots = 0;
    foreach (layers[i]) open_slots |= layers[i].slots;

    // Log interrupt level changes outside reset
    if (rst_n && irq !== irq_q && irq_fd != 0) $fdisplay(irq_fd, "%0d %0d", cycle, irq);
    irq_q <= rst_n ? irq : 1'b0;
  end

endmodule
