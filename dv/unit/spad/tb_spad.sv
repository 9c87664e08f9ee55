// Scratchpad testbench

module tb_spad;

  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int MAX_CYCLES = 200000;
  localparam int ACT_MACROS = 2;
  localparam int LOW_WORDS = 512;
  localparam int WORD_W = SPAD_WORD_W;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = ~clk;

  logic [            SPAD_ACT_BANKS-1:0] opf_act_rd_en = '0;
  logic [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] opf_act_rd_addr = '0;
  wire  [     SPAD_ACT_BANKS*WORD_W-1:0] spad_act_rd_data;
  logic [            SPAD_WGT_BANKS-1:0] opf_wgt_rd_en = '0;
  logic [SPAD_WGT_BANKS*SPAD_WGT_AW-1:0] opf_wgt_rd_addr = '0;
  wire  [     SPAD_WGT_BANKS*WORD_W-1:0] spad_wgt_rd_data;
  logic [            SPAD_ACT_BANKS-1:0] post_wr_valid = '0;
  logic [SPAD_ACT_BANKS*SPAD_ACT_AW-1:0] post_wr_addr = '0;
  logic [     SPAD_ACT_BANKS*WORD_W-1:0] post_wr_data = '0;
  wire  [            SPAD_ACT_BANKS-1:0] spad_post_wr_ready;
  wire  [            SPAD_ACT_BANKS-1:0] spad_post_wr_done;
  logic                                  dma_act_wr_valid = 1'b0;
  logic [                           2:0] dma_act_wr_bank = '0;
  logic [               SPAD_ACT_AW-1:0] dma_act_wr_addr = '0;
  logic [                    WORD_W-1:0] dma_act_wr_data = '0;
  wire                                   spad_dma_act_wr_ready;
  wire  [            SPAD_ACT_BANKS-1:0] spad_dma_act_wr_done;
  logic                                  dma_wgt_wr_valid = 1'b0;
  logic [                           1:0] dma_wgt_wr_bank = '0;
  logic [               SPAD_WGT_AW-1:0] dma_wgt_wr_addr = '0;
  logic [                    WORD_W-1:0] dma_wgt_wr_data = '0;
  wire                                   spad_dma_wgt_wr_ready;
  wire  [            SPAD_WGT_BANKS-1:0] spad_dma_wgt_wr_done;
  logic                                  dma_act_rd_valid = 1'b0;
  logic [                           2:0] dma_act_rd_bank = '0;
  logic [               SPAD_ACT_AW-1:0] dma_act_rd_addr = '0;
  wire                                   spad_dma_rd_ready;
  wire                                   spad_dma_rd_data_valid;
  wire  [                    WORD_W-1:0] spad_dma_rd_data;
  logic [ SPAD_ACT_BANKS*ACT_MACROS-1:0] pwr_act_sleep = '0;
  logic [            SPAD_WGT_BANKS-1:0] pwr_wgt_sleep = '0;

  wf_spad u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .opf_act_rd_en         (opf_act_rd_en),
      .opf_act_rd_addr       (opf_act_rd_addr),
      .spad_act_rd_data      (spad_act_rd_data),
      .opf_wgt_rd_en         (opf_wgt_rd_en),
      .opf_wgt_rd_addr       (opf_wgt_rd_addr),
      .spad_wgt_rd_data      (spad_wgt_rd_data),
      .post_wr_valid         (post_wr_valid),
      .post_wr_addr          (post_wr_addr),
      .post_wr_data          (post_wr_data),
      .spad_post_wr_ready    (spad_post_wr_ready),
      .spad_post_wr_done     (spad_post_wr_done),
      .dma_act_wr_valid      (dma_act_wr_valid),
      .dma_act_wr_bank       (dma_act_wr_bank),
      .dma_act_wr_addr       (dma_act_wr_addr),
      .dma_act_wr_data       (dma_act_wr_data),
      .spad_dma_act_wr_ready (spad_dma_act_wr_ready),
      .spad_dma_act_wr_done  (spad_dma_act_wr_done),
      .dma_wgt_wr_valid      (dma_wgt_wr_valid),
      .dma_wgt_wr_bank       (dma_wgt_wr_bank),
      .dma_wgt_wr_addr       (dma_wgt_wr_addr),
      .dma_wgt_wr_data       (dma_wgt_wr_data),
      .spad_dma_wgt_wr_ready (spad_dma_wgt_wr_ready),
      .spad_dma_wgt_wr_done  (spad_dma_wgt_wr_done),
      .dma_act_rd_valid      (dma_act_rd_valid),
      .dma_act_rd_bank       (dma_act_rd_bank),
      .dma_act_rd_addr       (dma_act_rd_addr),
      .spad_dma_rd_ready     (spad_dma_rd_ready),
      .spad_dma_rd_data_valid(spad_dma_rd_data_valid),
      .spad_dma_rd_data      (spad_dma_rd_data),
      .pwr_act_sleep         (pwr_act_sleep),
      .pwr_wgt_sleep         (pwr_wgt_sleep)
  );

  int errors = 0;
  int cycle = 0;

  task automatic fail(input string msg);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, msg);
  endtask

  // Reference memory, committed when a write-done pulse arrives
  logic [WORD_W-1:0] ref_act[SPAD_ACT_BANKS][SPAD_ACT_DEPTH];
  bit known_act[SPAD_ACT_BANKS][SPAD_ACT_DEPTH];
  int busy_act[SPAD_ACT_BANKS][SPAD_ACT_DEPTH];
  logic [WORD_W-1:0] ref_wgt[SPAD_WGT_BANKS][SPAD_WGT_DEPTH];
  bit known_wgt[SPAD_WGT_BANKS][SPAD_WGT_DEPTH];

  typedef struct {
    int addr;
    logic [WORD_W-1:0] data;
  } write_t;

  write_t post_open[SPAD_ACT_BANKS][$];
  write_t dma_act_open[SPAD_ACT_BANKS][$];
  write_t dma_wgt_open[SPAD_WGT_BANKS][$];

  typedef struct {
    int bank;
    int addr;
    logic [WORD_W-1:0] data;
  } read_t;

  read_t dma_rd_open[$];

  // Traffic controls
  int opf_act_rate = 0;
  int opf_wgt_rate = 0;
  bit opf_aligned = 0;
  int post_rate = 0;
  int dma_act_rate = 0;
  int dma_wgt_rate = 0;
  int dma_rd_rate = 0;
  int focus_bank = -1;
  int read_wpp = 0;
  int write_wpp = 0;
  int write_x = 0;
  int write_w = 0;
  int dma_act_accepts = 0;
  bit fill_mode = 0;
  int fill_next_act = 0;
  int fill_next_post = 0;
  int fill_next_wgt = 0;

  // Statistics
  int opf_reads = 0;
  int dma_reads = 0;
  int writes_done = 0;
  int post_stalls = 0;
  int dma_stalls = 0;
  int rd_accepts = 0;
  int rd_returns = 0;
  int sleep_waits = 0;

  bit post_busy[SPAD_ACT_BANKS];
  bit dma_act_busy = 0;
  bit dma_wgt_busy = 0;
  bit dma_rd_busy = 0;
  int read_x = 0;
  int read_w = 0;
  bit last_act_rd[SPAD_ACT_BANKS];
  bit last_wgt_rd[SPAD_WGT_BANKS];

  function automatic bit act_awake(input int bank, input int addr);
    return !pwr_act_sleep[bank*ACT_MACROS+(addr>=LOW_WORDS)];
  endfunction

  // Pick an address free for a new write: awake, no read outstanding
  function automatic int pick_write_addr(input int bank);
    for (int tries = 0; tries < 8; tries++) begin
      automatic int addr = $urandom % SPAD_ACT_DEPTH;
      if (act_awake(bank, addr) && busy_act[bank][addr] == 0) return addr;
    end
    return -1;
  endfunction

  // Pick an address whose value is settled and whose macro is awake
  function automatic int pick_read_addr(input int bank);
    for (int tries = 0; tries < 8; tries++) begin
      automatic int addr = $urandom % SPAD_ACT_DEPTH;
      if (act_awake(bank, addr) && known_act[bank][addr] && busy_act[bank][addr] == 0) return addr;
    end
    return -1;
  endfunction

  // Drive new requests between edges
  always @(negedge clk) begin
    if (rst_n) begin
      // Read each bank at most every other cycle, as operand fetch does
      for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
        automatic int addr = pick_read_addr(b);
        automatic bit go = !last_act_rd[b] && addr >= 0 && ($urandom % 100) < opf_act_rate;
        if (opf_aligned) go = addr >= 0 && cycle % 2 == 0 && opf_act_rate > 0;
        opf_act_rd_en[b] = go;
        opf_act_rd_addr[b*SPAD_ACT_AW+:SPAD_ACT_AW] = go ? SPAD_ACT_AW'(addr) : SPAD_ACT_AW'($urandom);
      end
      for (int b = 0; b < SPAD_WGT_BANKS; b++) begin
        automatic int addr = $urandom % SPAD_WGT_DEPTH;
        automatic
        bit
        go = !last_wgt_rd[b] && !pwr_wgt_sleep[b] && known_wgt[b][addr] &&
            ($urandom % 100) < opf_wgt_rate;
        opf_wgt_rd_en[b] = go;
        opf_wgt_rd_addr[b*SPAD_WGT_AW+:SPAD_WGT_AW] = SPAD_WGT_AW'(addr);
      end

      // Write from the post-processor, several banks at once
      for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
        if (!post_busy[b]) begin
          automatic int addr = -1;
          if (fill_mode) begin
            if (fill_next_post < SPAD_ACT_BANKS * (SPAD_ACT_DEPTH - LOW_WORDS) &&
                fill_next_post % SPAD_ACT_BANKS == b) begin
              addr = LOW_WORDS + fill_next_post / SPAD_ACT_BANKS;
              fill_next_post++;
            end
          end else if ((focus_bank < 0 || focus_bank == b) && ($urandom % 100) < post_rate) begin
            addr = pick_write_addr(b);
          end
          post_wr_valid[b] = addr >= 0;
          if (addr >= 0) begin
            post_busy[b] = 1;
            busy_act[b][addr]++;
            post_wr_addr[b*SPAD_ACT_AW+:SPAD_ACT_AW] = SPAD_ACT_AW'(addr);
            post_wr_data[b*WORD_W+:WORD_W] = {$urandom, $urandom};
          end
        end
      end

      // Write activations from the DMA
      if (!dma_act_busy) begin
        automatic int bank = (focus_bank >= 0) ? focus_bank : $urandom % SPAD_ACT_BANKS;
        automatic int addr = -1;
        if (write_wpp > 0) bank = (write_x + write_w) % SPAD_ACT_BANKS;
        if (fill_mode) begin
          if (fill_next_act < SPAD_ACT_BANKS * LOW_WORDS) begin
            bank = fill_next_act % SPAD_ACT_BANKS;
            addr = fill_next_act / SPAD_ACT_BANKS;
            fill_next_act++;
          end
        end else if (($urandom % 100) < dma_act_rate) begin
          addr = pick_write_addr(bank);
        end
        dma_act_wr_valid = addr >= 0;
        if (addr >= 0) begin
          dma_act_busy = 1;
          busy_act[bank][addr]++;
          dma_act_wr_bank = 3'(bank);
          dma_act_wr_addr = SPAD_ACT_AW'(addr);
          dma_act_wr_data = {$urandom, $urandom};
          if (write_wpp > 0) begin
            write_w++;
            if (write_w == write_wpp) begin
              write_w = 0;
              write_x++;
            end
          end
        end
      end

      // Write weights from the DMA
      if (!dma_wgt_busy) begin
        automatic int bank = $urandom % SPAD_WGT_BANKS;
        automatic int addr = $urandom % SPAD_WGT_DEPTH;
        automatic bit go = !pwr_wgt_sleep[bank] && ($urandom % 100) < dma_wgt_rate;
        if (fill_mode) begin
          go   = fill_next_wgt < SPAD_WGT_BANKS * SPAD_WGT_DEPTH;
          bank = fill_next_wgt % SPAD_WGT_BANKS;
          addr = fill_next_wgt / SPAD_WGT_BANKS;
          if (go) fill_next_wgt++;
        end
        dma_wgt_wr_valid = go;
        if (go) begin
          dma_wgt_busy = 1;
          dma_wgt_wr_bank = 2'(bank);
          dma_wgt_wr_addr = SPAD_WGT_AW'(addr);
          dma_wgt_wr_data = {$urandom, $urandom};
        end
      end

      // Read for the DMA in store order, word w of pixel x from bank (x + w) mod 8
      if (!dma_rd_busy) begin
        automatic
        int
        bank = (read_wpp > 0) ? (read_x + read_w) % SPAD_ACT_BANKS : $urandom % SPAD_ACT_BANKS;
        automatic int addr = pick_read_addr(bank);
        automatic bit go = addr >= 0 && ($urandom % 100) < dma_rd_rate;
        dma_act_rd_valid = go;
        if (go) begin
          dma_rd_busy = 1;
          busy_act[bank][addr]++;
          dma_act_rd_bank = 3'(bank);
          dma_act_rd_addr = SPAD_ACT_AW'(addr);
          if (read_wpp > 0) begin
            read_w++;
            if (read_w == read_wpp) begin
              read_w = 0;
              read_x++;
            end
          end
        end
      end
    end
  end

  // Expected operand fetch data two cycles after the request
  logic [WORD_W-1:0] act_pipe[SPAD_ACT_BANKS];
  bit act_pipe_valid[SPAD_ACT_BANKS];
  logic [WORD_W-1:0] act_out[SPAD_ACT_BANKS];
  bit act_out_valid[SPAD_ACT_BANKS];
  logic [WORD_W-1:0] wgt_pipe[SPAD_WGT_BANKS];
  bit wgt_pipe_valid[SPAD_WGT_BANKS];
  logic [WORD_W-1:0] wgt_out[SPAD_WGT_BANKS];
  bit wgt_out_valid[SPAD_WGT_BANKS];

  // Check and record at each edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // Commit writes that reached a macro
      for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
        if (spad_post_wr_done[b]) begin
          if (post_open[b].size() == 0) begin
            fail($sformatf("post write done on bank %0d with none queued", b));
          end else begin
            automatic write_t w = post_open[b].pop_front();
            ref_act[b][w.addr]   = w.data;
            known_act[b][w.addr] = 1;
            busy_act[b][w.addr]--;
            writes_done++;
          end
        end
        if (spad_dma_act_wr_done[b]) begin
          if (dma_act_open[b].size() == 0) begin
            fail($sformatf("DMA write done on bank %0d with none queued", b));
          end else begin
            automatic write_t w = dma_act_open[b].pop_front();
            ref_act[b][w.addr]   = w.data;
            known_act[b][w.addr] = 1;
            busy_act[b][w.addr]--;
            writes_done++;
          end
        end
      end
      for (int b = 0; b < SPAD_WGT_BANKS; b++) begin
        if (spad_dma_wgt_wr_done[b]) begin
          if (dma_wgt_open[b].size() == 0) begin
            fail($sformatf("weight write done on bank %0d with none queued", b));
          end else begin
            automatic write_t w = dma_wgt_open[b].pop_front();
            ref_wgt[b][w.addr]   = w.data;
            known_wgt[b][w.addr] = 1;
            writes_done++;
          end
        end
      end

      // Check that read data changes exactly two cycles after each read
      for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
        if (act_out_valid[b] && spad_act_rd_data[b*WORD_W+:WORD_W] !== act_out[b])
          fail($sformatf(
               "activation bank %0d read data %h, expected %h",
               b,
               spad_act_rd_data[b*WORD_W+:WORD_W],
               act_out[b]
               ));
        if (act_pipe_valid[b]) begin
          act_out[b] = act_pipe[b];
          act_out_valid[b] = 1;
        end
        act_pipe_valid[b] = opf_act_rd_en[b];
        if (opf_act_rd_en[b]) begin
          act_pipe[b] = ref_act[b][opf_act_rd_addr[b*SPAD_ACT_AW+:SPAD_ACT_AW]];
          opf_reads++;
        end
        last_act_rd[b] = opf_act_rd_en[b];
      end
      for (int b = 0; b < SPAD_WGT_BANKS; b++) begin
        if (wgt_out_valid[b] && spad_wgt_rd_data[b*WORD_W+:WORD_W] !== wgt_out[b])
          fail($sformatf(
               "weight bank %0d read data %h, expected %h",
               b,
               spad_wgt_rd_data[b*WORD_W+:WORD_W],
               wgt_out[b]
               ));
        if (wgt_pipe_valid[b]) begin
          wgt_out[b] = wgt_pipe[b];
          wgt_out_valid[b] = 1;
        end
        wgt_pipe_valid[b] = opf_wgt_rd_en[b];
        if (opf_wgt_rd_en[b]) begin
          wgt_pipe[b] = ref_wgt[b][opf_wgt_rd_addr[b*SPAD_WGT_AW+:SPAD_WGT_AW]];
          opf_reads++;
        end
        last_wgt_rd[b] = opf_wgt_rd_en[b];
      end

      // Check DMA read data in request order
      if (spad_dma_rd_data_valid) begin
        rd_returns++;
        if (dma_rd_open.size() == 0) begin
          fail("DMA read data with no request open");
        end else begin
          automatic read_t r = dma_rd_open.pop_front();
          busy_act[r.bank][r.addr]--;
          dma_reads++;
          if (spad_dma_rd_data !== r.data)
            fail($sformatf(
                 "DMA read of bank %0d address %0d gave %h, expected %h",
                 r.bank,
                 r.addr,
                 spad_dma_rd_data,
                 r.data
                 ));
        end
      end

      // Take accepted requests
      for (int b = 0; b < SPAD_ACT_BANKS; b++) begin
        if (post_wr_valid[b] && spad_post_wr_ready[b]) begin
          post_open[b].push_back('{int'(post_wr_addr[b*SPAD_ACT_AW+:SPAD_ACT_AW]),
                                 post_wr_data[b*WORD_W+:WORD_W]});
          post_busy[b] = 0;
        end else if (post_wr_valid[b]) begin
          post_stalls++;
        end
      end
      if (dma_act_wr_valid && spad_dma_act_wr_ready) begin
        dma_act_open[dma_act_wr_bank].push_back('{int'(dma_act_wr_addr), dma_act_wr_data});
        dma_act_busy = 0;
        dma_act_accepts++;
      end else if (dma_act_wr_valid) begin
        dma_stalls++;
      end
      if (dma_wgt_wr_valid && spad_dma_wgt_wr_ready) begin
        dma_wgt_open[dma_wgt_wr_bank].push_back('{int'(dma_wgt_wr_addr), dma_wgt_wr_data});
        dma_wgt_busy = 0;
      end
      if (dma_act_rd_valid && spad_dma_rd_ready) begin
        dma_rd_open.push_back('{int'(dma_act_rd_bank), int'(dma_act_rd_addr),
                              ref_act[dma_act_rd_bank][dma_act_rd_addr]});
        dma_rd_busy = 0;
        rd_accepts++;
      end
    end
  end

  // Check that a sleeping macro sees no clock edge
  for (genvar b = 0; b < SPAD_ACT_BANKS; b++) begin : g_act_clock
    for (genvar m = 0; m < ACT_MACROS; m++) begin : g_macro
      always @(posedge u_dut.g_act[b].u_bank.macro_clk[m]) begin
        if (rst_n && pwr_act_sleep[b*ACT_MACROS+m])
          fail($sformatf("clock on sleeping macro %0d of bank %0d", m, b));
      end
    end
  end

  for (genvar b = 0; b < SPAD_WGT_BANKS; b++) begin : g_wgt_clock
    always @(posedge u_dut.g_wgt[b].u_bank.macro_clk) begin
      if (rst_n && pwr_wgt_sleep[b]) fail($sformatf("clock on sleeping weight bank %0d", b));
    end
  end

  // Watchdog
  initial begin
    repeat (MAX_CYCLES) @(posedge clk);
    $display("TEST FAILED: watchdog after %0d cycles", MAX_CYCLES);
    $finish;
  end

  task automatic quiet_traffic();
    opf_act_rate = 0;
    opf_wgt_rate = 0;
    opf_aligned = 0;
    post_rate = 0;
    dma_act_rate = 0;
    dma_wgt_rate = 0;
    dma_rd_rate = 0;
    focus_bank = -1;
    read_wpp = 0;
    write_wpp = 0;
  endtask

  function automatic bit all_idle();
    if (dma_rd_open.size() != 0 || dma_act_busy || dma_wgt_busy || dma_rd_busy) return 0;
    for (int b = 0; b < SPAD_ACT_BANKS; b++)
    if (post_open[b].size() != 0 || dma_act_open[b].size() != 0 || post_busy[b]) return 0;
    for (int b = 0; b < SPAD_WGT_BANKS; b++) if (dma_wgt_open[b].size() != 0) return 0;
    return 1;
  endfunction

  task automatic drain();
    quiet_traffic();
    do @(posedge clk); while (!all_idle());
    repeat (4) @(posedge clk);
  endtask

  // Measure DMA words per cycle, with operand fetch on every even cycle of every bank
  task automatic measure(input bit reads, input int wpp, input bit with_opf);
    int start_count;
    int words;
    string load;
    load = with_opf ? "operand fetch on half the cycles" : "no operand fetch";
    quiet_traffic();
    opf_aligned  = with_opf;
    opf_act_rate = with_opf ? 100 : 0;
    if (reads) begin
      dma_rd_rate = 100;
      read_wpp = wpp;
      read_x = 0;
      read_w = 0;
    end else begin
      dma_act_rate = 100;
      write_wpp = wpp;
      write_x = 0;
      write_w = 0;
    end
    repeat (50) @(posedge clk);
    start_count = reads ? rd_returns : dma_act_accepts;
    repeat (2000) @(posedge clk);
    words = (reads ? rd_returns : dma_act_accepts) - start_count;
    $display("[tb_spad] DMA %0s, %0d words per pixel, %0s: %0d.%02d words per cycle",
             reads ? "reads" : "writes", wpp, load, words / 2000, (words % 2000) / 20);
    if (with_opf && words < 1700) fail("DMA throughput below 0.85 word per cycle");
    drain();
  endtask

  initial begin
    int start_done;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Fill every word through the DMA and post ports
    $display("[tb_spad] filling all banks");
    fill_mode = 1;
    wait (fill_next_act == SPAD_ACT_BANKS * LOW_WORDS &&
          fill_next_post == SPAD_ACT_BANKS * (SPAD_ACT_DEPTH - LOW_WORDS) &&
          fill_next_wgt == SPAD_WGT_BANKS * SPAD_WGT_DEPTH);
    fill_mode = 0;
    drain();
    for (int b = 0; b < SPAD_ACT_BANKS; b++)
    for (int a = 0; a < SPAD_ACT_DEPTH; a++) if (!known_act[b][a]) fail("fill missed a word");
    $display("[tb_spad] fill done at cycle %0d, %0d writes", cycle, writes_done);

    // Run random traffic on every port
    $display("[tb_spad] random traffic");
    opf_act_rate = 60;
    opf_wgt_rate = 60;
    post_rate = 30;
    dma_act_rate = 50;
    dma_wgt_rate = 50;
    dma_rd_rate = 50;
    repeat (20000) @(posedge clk);
    drain();
    $display("[tb_spad] %0d operand reads, %0d DMA reads, %0d writes checked", opf_reads,
             dma_reads, writes_done);

    // Fill the queues by sending every writer to one bank
    $display("[tb_spad] backpressure on one bank");
    for (int b = 0; b < SPAD_ACT_BANKS; b += 3) begin
      focus_bank = b;
      opf_act_rate = 100;
      post_rate = 100;
      dma_act_rate = 100;
      dma_rd_rate = 30;
      repeat (2000) @(posedge clk);
      drain();
    end
    $display("[tb_spad] %0d post and %0d DMA cycles held by a full queue", post_stalls, dma_stalls);
    if (post_stalls == 0 || dma_stalls == 0) fail("write queues never filled");

    // Measure DMA throughput
    measure(1, 1, 0);
    for (int wpp = 1; wpp <= 8; wpp *= 2) measure(1, wpp, 1);
    for (int wpp = 1; wpp <= 8; wpp *= 2) measure(0, wpp, 1);

    // Sleep and wake macros while the others carry traffic
    $display("[tb_spad] sleep and wake");
    for (int round = 0; round < 6; round++) begin
      drain();
      @(negedge clk);
      pwr_act_sleep = 16'($urandom);
      pwr_wgt_sleep = 4'($urandom);
      opf_act_rate = 60;
      opf_wgt_rate = 60;
      post_rate = 30;
      dma_act_rate = 50;
      dma_wgt_rate = 50;
      dma_rd_rate = 50;
      repeat (1500) @(posedge clk);
      drain();
      @(negedge clk);
      pwr_act_sleep = '0;
      pwr_wgt_sleep = '0;
      opf_act_rate  = 60;
      opf_wgt_rate  = 60;
      dma_rd_rate   = 50;
      repeat (1000) @(posedge clk);
    end
    drain();

    // Hold a write for a sleeping macro until the wake
    $display("[tb_spad] write held until wake");
    @(negedge clk);
    pwr_act_sleep[2*ACT_MACROS+1] = 1'b1;
    pwr_wgt_sleep[1] = 1'b1;
    @(negedge clk);
    dma_act_wr_valid = 1'b1;
    dma_act_wr_bank  = 3'd2;
    dma_act_wr_addr  = 10'd700;
    dma_act_wr_data  = {$urandom, $urandom};
    busy_act[2][700]++;
    dma_act_busy = 1;
    start_done   = writes_done;
    @(negedge clk);
    dma_act_wr_valid = 1'b0;
    repeat (30) begin
      @(negedge clk);
      if (spad_dma_act_wr_done[2]) fail("write reached a sleeping macro");
      sleep_waits++;
    end
    pwr_act_sleep = '0;
    pwr_wgt_sleep = '0;
    repeat (3) @(negedge clk);
    if (writes_done != start_done + 1) fail("held write did not complete after wake");
    opf_act_rate = 100;
    repeat (200) @(posedge clk);
    drain();

    $display("[tb_spad] %0d operand reads, %0d DMA reads, %0d writes checked", opf_reads,
             dma_reads, writes_done);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
