// Radar APB register file

module wf_rdr_regs (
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
    output wire        reg_enable,
    output wire        reg_pwr_en,
    output wire        reg_abort,
    output wire        reg_credit_clr,
    output wire        reg_push,
    output wire [31:0] reg_push_addr,
    output wire        reg_block,
    input  wire        seq_push_refused,
    input  wire        seq_busy,
    input  wire        seq_drain,
    input  wire [ 1:0] seq_qlevel,
    input  wire [ 2:0] seq_pass,
    input  wire        seq_axi_idle,
    input  wire        seq_ev_frame,
    input  wire        seq_ev_error,
    input  wire        seq_ev_abort,
    input  wire [ 7:0] seq_err_code,
    input  wire [ 7:0] seq_err_field,
    input  wire [ 2:0] seq_err_pass,
    input  wire [ 7:0] seq_err_frame,
    input  wire [15:0] seq_credit_count,
    input  wire [15:0] seq_credit_debt,
    output reg         irq
);

  // Shared tables define more names than one unit uses
  /* verilator lint_off UNUSEDPARAM */
  `include "wf_rdr_params.vh"
  `include "wf_rdr_regs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer ADDR_LSB = 3;
  localparam integer BYTE_W = 8;

  // pprot carries no meaning for this slave
  /* verilator lint_off UNUSEDSIGNAL */
  wire unused_prot = ^pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  reg regs_ready;
  reg ctrl_enable;
  reg ctrl_pwr_en;
  reg ctrl_abort;
  reg ctrl_credit_clr;
  reg [RDR_IRQ_W-1:0] irq_status;
  reg [RDR_IRQ_W-1:0] irq_enable;
  reg [31:ADDR_LSB] frame_addr;
  reg push_pulse;
  reg [31:0] err_info;
  reg [31:0] frames_done;
  wire addr_hit;

  // Decode access
  wire apb_access = psel && penable && regs_ready;
  wire apb_write = apb_access && pwrite && addr_hit;
  wire [31:ADDR_LSB] frame_addr_mask = {
    {BYTE_W{pstrb[3]}}, {BYTE_W{pstrb[2]}}, {BYTE_W{pstrb[1]}}, {(BYTE_W - ADDR_LSB) {pstrb[0]}}
  };

  function reg_mapped;
    input [11:0] addr;
    begin
      case (addr)
        RDR_REG_ID, RDR_REG_VERSION, RDR_REG_CTRL, RDR_REG_STATUS, RDR_REG_IRQ_STATUS,
        RDR_REG_IRQ_ENABLE, RDR_REG_FRAME_ADDR, RDR_REG_FRAME_PUSH, RDR_REG_ERR_INFO,
        RDR_REG_FRAMES_DONE, RDR_REG_CREDITS, RDR_REG_CONST_SIZE, RDR_REG_CONST_MEM:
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

  wire wr_ctrl = apb_write && (paddr == RDR_REG_CTRL);
  wire wr_irq_status = apb_write && (paddr == RDR_REG_IRQ_STATUS) && pstrb[0];
  wire wr_irq_enable = apb_write && (paddr == RDR_REG_IRQ_ENABLE) && pstrb[0];
  wire wr_frame_addr = apb_write && (paddr == RDR_REG_FRAME_ADDR);
  wire wr_frame_push = apb_write && (paddr == RDR_REG_FRAME_PUSH) && (|pstrb);

  // Write control and its pulses
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable     <= 1'b0;
      ctrl_pwr_en     <= 1'b1;
      ctrl_abort      <= 1'b0;
      ctrl_credit_clr <= 1'b0;
    end else begin
      ctrl_abort      <= wr_ctrl && pstrb[0] && pwdata[RDR_CTRL_ABORT_BIT];
      ctrl_credit_clr <= wr_ctrl && pstrb[0] && pwdata[RDR_CTRL_CREDIT_CLR_BIT];
      if (wr_ctrl && pstrb[0]) ctrl_enable <= pwdata[RDR_CTRL_ENABLE_BIT];
      if (wr_ctrl && pstrb[1]) ctrl_pwr_en <= pwdata[RDR_CTRL_PWR_EN_BIT];
    end
  end

  // Collect interrupt events
  wire [RDR_IRQ_W-1:0] irq_events;
  wire [RDR_IRQ_W-1:0] irq_clear = wr_irq_status ? pwdata[RDR_IRQ_W-1:0] : {RDR_IRQ_W{1'b0}};

  assign irq_events[RDR_IRQ_FRAME_BIT] = seq_ev_frame;
  assign irq_events[RDR_IRQ_ERROR_BIT] = seq_ev_error;
  assign irq_events[RDR_IRQ_ABORT_BIT] = seq_ev_abort;
  assign irq_events[RDR_IRQ_PUSH_BIT]  = seq_push_refused;

  wire [RDR_IRQ_W-1:0] irq_status_next = (irq_status & ~irq_clear) | irq_events;
  wire [RDR_IRQ_W-1:0] irq_enable_next = wr_irq_enable ? pwdata[RDR_IRQ_W-1:0] : irq_enable;

  // Register the interrupt from the next status and enable
  // The port then changes in the same cycle as the registers and still
  // comes straight from a flop.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status <= {RDR_IRQ_W{1'b0}};
      irq_enable <= {RDR_IRQ_W{1'b0}};
      irq        <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq        <= |(irq_status_next & irq_enable_next);
    end
  end

  // Hold frame address and push
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_addr <= {(32 - ADDR_LSB) {1'b0}};
      push_pulse <= 1'b0;
    end else begin
      if (wr_frame_addr)
        frame_addr <= (frame_addr & ~frame_addr_mask) | (pwdata[31:ADDR_LSB] & frame_addr_mask);
      push_pulse <= wr_frame_push;
    end
  end

  // Record errors and count frames
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_info    <= 32'd0;
      frames_done <= 32'd0;
    end else begin
      if (seq_ev_error || seq_ev_abort) begin
        err_info <= {seq_err_frame, 5'd0, seq_err_pass, seq_err_field, seq_err_code};
      end
      if (seq_ev_frame) frames_done <= frames_done + 32'd1;
    end
  end

  assign reg_enable     = ctrl_enable;
  assign reg_pwr_en     = ctrl_pwr_en;
  assign reg_abort      = ctrl_abort;
  assign reg_credit_clr = ctrl_credit_clr;
  assign reg_push       = push_pulse;
  assign reg_push_addr  = {frame_addr, {ADDR_LSB{1'b0}}};
  assign reg_block      = irq_status[RDR_IRQ_ERROR_BIT] | irq_status[RDR_IRQ_ABORT_BIT];

  // Select read data
  always @(*) begin
    prdata = 32'd0;
    case (paddr)
      RDR_REG_ID: prdata = RDR_ID_VALUE;
      RDR_REG_VERSION: prdata = RDR_VERSION_VALUE;
      RDR_REG_CTRL: begin
        prdata[RDR_CTRL_ENABLE_BIT] = ctrl_enable;
        prdata[RDR_CTRL_PWR_EN_BIT] = ctrl_pwr_en;
      end
      RDR_REG_STATUS: begin
        prdata[RDR_STATUS_BUSY_BIT] = seq_busy;
        prdata[RDR_STATUS_DRAIN_BIT] = seq_drain;
        prdata[RDR_STATUS_BLOCK_BIT] = seq_drain | reg_block;
        prdata[RDR_STATUS_QLEVEL_LSB+:2] = seq_qlevel;
        prdata[RDR_STATUS_PASS_LSB+:RDR_PASS_W] = seq_pass;
        prdata[RDR_STATUS_AXI_IDLE_BIT] = seq_axi_idle;
      end
      RDR_REG_IRQ_STATUS: prdata[RDR_IRQ_W-1:0] = irq_status;
      RDR_REG_IRQ_ENABLE: prdata[RDR_IRQ_W-1:0] = irq_enable;
      RDR_REG_FRAME_ADDR: prdata = reg_push_addr;
      RDR_REG_ERR_INFO: prdata = err_info;
      RDR_REG_FRAMES_DONE: prdata = frames_done;
      RDR_REG_CREDITS: begin
        prdata[RDR_CREDITS_COUNT_LSB+:RDR_COUNT_W] = seq_credit_count;
        prdata[RDR_CREDITS_DEBT_LSB+:RDR_COUNT_W]  = seq_credit_debt;
      end
      RDR_REG_CONST_SIZE: prdata = RDR_CONST_SIZE_VALUE;
      RDR_REG_CONST_MEM: prdata = RDR_CONST_MEM_VALUE;
      default: prdata = 32'd0;
    endcase
  end

endmodule
