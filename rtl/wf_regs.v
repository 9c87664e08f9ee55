// APB register file

module wf_regs (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        psel,
    input  wire        penable,
    input  wire        pwrite,
    input  wire [11:0] paddr,
    input  wire [31:0] pwdata,
    input  wire [ 3:0] pstrb,
    input  wire [ 2:0] pprot,
    output reg  [31:0] prdata,
    output wire        pready,
    output wire        pslverr,
    output wire        regs_enable,
    output wire        regs_abort,
    output wire        regs_pwr_en,
    output wire        regs_push_valid,
    output wire [31:0] regs_push_addr,
    output wire [ 7:0] regs_push_count,
    output wire        regs_status_pending,
    input  wire        cmd_push_err,
    input  wire        cmd_ev_job_done,
    input  wire        cmd_ev_error,
    input  wire        cmd_ev_abort_done,
    input  wire [ 7:0] cmd_err_code,
    input  wire [ 7:0] cmd_err_layer,
    input  wire [ 7:0] cmd_err_job,
    input  wire        cmd_busy,
    input  wire        cmd_draining,
    input  wire [ 2:0] cmd_qlevel,
    output reg         irq
);

  // Shared tables define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_params.vh"
  `include "wf_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer JOB_ADDR_LSB = 6;
  localparam integer BYTE_W = 8;

  // Published constants
  localparam [31:0] CONST_TERMS_VALUE = {20'd0, NPU_TERMS_INT16[3:0], 4'd0, NPU_TERMS_INT8[3:0]};
  localparam integer KIB_BITS = 8192;
  localparam integer CONST_LANES = NPU_ROWS * NPU_COLS * NPU_LANES;
  localparam integer CONST_ACT_KIB = SPAD_ACT_BANKS * SPAD_ACT_DEPTH * SPAD_WORD_W / KIB_BITS;
  localparam integer CONST_WGT_KIB = SPAD_WGT_BANKS * SPAD_WGT_DEPTH * SPAD_WORD_W / KIB_BITS;
  localparam [31:0] CONST_SIZE_VALUE = {CONST_WGT_KIB[7:0], CONST_ACT_KIB[7:0], CONST_LANES[15:0]};
  localparam [31:0] CONST_ARRAY_VALUE = {
    SPAD_WGT_SLOTS[3:0],
    SPAD_ACT_SLOTS[3:0],
    SPAD_WGT_BANKS[3:0],
    SPAD_ACT_BANKS[3:0],
    3'd0,
    NPU_LANES[4:0],
    NPU_COLS[3:0],
    NPU_ROWS[3:0]
  };

  // pprot carries no meaning for this slave
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prot = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  reg regs_ready;
  reg ctrl_enable;
  reg ctrl_pwr_en;
  reg ctrl_abort;
  reg [IRQ_W-1:0] irq_status;
  reg [IRQ_W-1:0] irq_enable;
  reg [31:JOB_ADDR_LSB] job_addr;
  reg push_valid;
  reg [JOB_COUNT_W-1:0] push_count;
  reg [31:0] err_info;
  reg [31:0] jobs_done;
  wire addr_hit;

  // Decode access
  wire apb_access = psel && penable && regs_ready;
  wire apb_write = apb_access && pwrite && addr_hit;
  wire [31:JOB_ADDR_LSB] job_addr_mask = {
    {BYTE_W{pstrb[3]}}, {BYTE_W{pstrb[2]}}, {BYTE_W{pstrb[1]}}, {(BYTE_W - JOB_ADDR_LSB) {pstrb[0]}}
  };

  function reg_mapped;
    input [11:0] addr;
    begin
      case (addr)
        REG_ID, REG_VERSION, REG_CTRL, REG_STATUS, REG_IRQ_STATUS, REG_IRQ_ENABLE,
        REG_JOB_ADDR, REG_JOB_PUSH, REG_ERR_INFO, REG_JOBS_DONE, REG_CONST_TERMS,
        REG_CONST_SIZE, REG_CONST_ARRAY:
        reg_mapped = 1'b1;
        default: reg_mapped = 1'b0;
      endcase
    end
  endfunction

  // Decode with a continuous assignment, because an address that never
  // changes after time zero would not wake a combinational block.
  assign addr_hit = reg_mapped(paddr);

  assign pready   = regs_ready;
  assign pslverr  = apb_access && !addr_hit;

  // Hold pready low until the reset has left the block
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) regs_ready <= 1'b0;
    else regs_ready <= 1'b1;
  end

  wire wr_ctrl = apb_write && (paddr == REG_CTRL);
  wire wr_irq_status = apb_write && (paddr == REG_IRQ_STATUS);
  wire wr_irq_enable = apb_write && (paddr == REG_IRQ_ENABLE);
  wire wr_job_addr = apb_write && (paddr == REG_JOB_ADDR);
  wire wr_job_push = apb_write && (paddr == REG_JOB_PUSH) && pstrb[0];

  // Control register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable <= 1'b0;
      ctrl_pwr_en <= 1'b1;
      ctrl_abort  <= 1'b0;
    end else begin
      ctrl_abort <= wr_ctrl && pstrb[0] && pwdata[CTRL_ABORT_BIT];
      if (wr_ctrl && pstrb[0]) ctrl_enable <= pwdata[CTRL_ENABLE_BIT];
      if (wr_ctrl && pstrb[1]) ctrl_pwr_en <= pwdata[CTRL_PWR_EN_BIT];
    end
  end

  // Interrupt status and enable
  wire [IRQ_W-1:0] irq_events;
  wire [IRQ_W-1:0] irq_clear = wr_irq_status ? (pwdata[IRQ_W-1:0] & {IRQ_W{pstrb[0]}}) : {IRQ_W{1'b0}};

  assign irq_events[IRQ_JOB_DONE_BIT]   = cmd_ev_job_done;
  assign irq_events[IRQ_ERROR_BIT]      = cmd_ev_error;
  assign irq_events[IRQ_ABORT_DONE_BIT] = cmd_ev_abort_done;
  assign irq_events[IRQ_PUSH_ERR_BIT]   = cmd_push_err;

  wire [IRQ_W-1:0] irq_status_next = (irq_status & ~irq_clear) | irq_events;
  wire [IRQ_W-1:0] irq_enable_next = (wr_irq_enable && pstrb[0]) ? pwdata[IRQ_W-1:0] : irq_enable;

  // Register the interrupt from the next status and enable
  // The port then changes in the same cycle as IRQ_STATUS and IRQ_ENABLE,
  // and still comes straight from a flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {IRQ_W{1'b0}};
      irq_enable <= {IRQ_W{1'b0}};
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
    end
  end

  // Job address and push
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      job_addr   <= {(32 - JOB_ADDR_LSB) {1'b0}};
      push_valid <= 1'b0;
      push_count <= {JOB_COUNT_W{1'b0}};
    end else begin
      if (wr_job_addr)
        job_addr <= (job_addr & ~job_addr_mask) | (pwdata[31:JOB_ADDR_LSB] & job_addr_mask);
      push_valid <= wr_job_push;
      if (wr_job_push) push_count <= pwdata[JOB_COUNT_LSB+:JOB_COUNT_W];
    end
  end

  assign regs_push_valid = push_valid;
  assign regs_push_addr  = {job_addr, {JOB_ADDR_LSB{1'b0}}};
  assign regs_push_count = push_count;

  // Error information and job counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_info  <= 32'd0;
      jobs_done <= 32'd0;
    end else begin
      if (cmd_ev_error) begin
        err_info[ERR_CODE_LSB+:ERR_CODE_W]   <= cmd_err_code;
        err_info[ERR_LAYER_LSB+:ERR_LAYER_W] <= cmd_err_layer;
        err_info[ERR_JOB_LSB+:ERR_JOB_W]     <= cmd_err_job;
      end
      if (cmd_ev_job_done) jobs_done <= jobs_done + 32'd1;
    end
  end

  assign regs_enable = ctrl_enable;
  assign regs_abort = ctrl_abort;
  assign regs_pwr_en = ctrl_pwr_en;
  assign regs_status_pending = irq_status[IRQ_ERROR_BIT] | irq_status[IRQ_ABORT_DONE_BIT];

  // Read data
  always @(*) begin
    prdata = 32'd0;
    case (paddr)
      REG_ID: prdata = REG_ID_VALUE;
      REG_VERSION: prdata = REG_VERSION_VALUE;
      REG_CTRL: begin
        prdata[CTRL_ENABLE_BIT] = ctrl_enable;
        prdata[CTRL_PWR_EN_BIT] = ctrl_pwr_en;
      end
      REG_STATUS: begin
        prdata[STATUS_BUSY_BIT] = cmd_busy;
        prdata[STATUS_DRAINING_BIT] = cmd_draining;
        prdata[STATUS_PUSH_BLOCKED_BIT] = cmd_draining | regs_status_pending;
        prdata[STATUS_QLEVEL_LSB+:STATUS_QLEVEL_W] = cmd_qlevel;
      end
      REG_IRQ_STATUS: prdata[IRQ_W-1:0] = irq_status;
      REG_IRQ_ENABLE: prdata[IRQ_W-1:0] = irq_enable;
      REG_JOB_ADDR: prdata = {job_addr, {JOB_ADDR_LSB{1'b0}}};
      REG_ERR_INFO: prdata = err_info;
      REG_JOBS_DONE: prdata = jobs_done;
      REG_CONST_TERMS: prdata = CONST_TERMS_VALUE;
      REG_CONST_SIZE: prdata = CONST_SIZE_VALUE;
      REG_CONST_ARRAY: prdata = CONST_ARRAY_VALUE;
      default: prdata = 32'd0;
    endcase
  end

endmodule
