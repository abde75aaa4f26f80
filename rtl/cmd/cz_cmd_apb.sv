// Register file and interrupts of the command front end.
module cz_cmd_apb
  import cz_pkg::*;
#(
    localparam int unsigned FifoCountWidth = $clog2(CmdFifoDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 completer
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [ApbAddrWidth-1:0] apb_paddr_i,
    input  logic [ApbDataWidth-1:0] apb_pwdata_i,
    output logic                    apb_pready_o,
    output logic [ApbDataWidth-1:0] apb_prdata_o,
    output logic                    apb_pslverr_o,
    output logic                    irq_o,

    // Command FIFO push side
    output logic                      push_valid_o,
    input  logic                      push_ready_i,
    output logic [  ApbDataWidth-1:0] push_data_o,
    input  logic [FifoCountWidth-1:0] fifo_count_i,

    // Events
    input logic                         cmd_err_valid_i,
    input logic     [              7:0] cmd_err_opcode_i,
    input cmd_err_e                     cmd_err_code_i,
    input logic                         fence_valid_i,
    input logic     [ ApbDataWidth-1:0] fence_value_i,
    input logic                         query_done_valid_i,
    input logic     [NumQuerySlots-1:0] query_done_i,
    input logic                         axi_err_valid_i,
    input axi_err_t                     axi_err_i,

    // Status
    input  logic                                 busy_i,
    input  logic                                 surface_valid_i,
    input  logic                                 quiesce_i,
    input  logic [ NumCtx-1:0]                   ctx_busy_i,
    input  logic [       15:0]                   pwr_status_i,
    input  logic [NumPerf-1:0][ApbDataWidth-1:0] perf_i,
    output logic                                 perf_clear_o
);
  `include "cz_assert.svh"

  localparam int unsigned InfoValidBit = 31;
  localparam logic [ApbAddrWidth-1:0] PerfLast = RegPerfBase + ApbAddrWidth'(4 * (NumPerf - 1));

  typedef struct packed {
    logic valid;
    logic [7:0] opcode;
    cmd_err_e code;
  } cmd_err_info_t;

  typedef struct packed {
    logic valid;
    logic [AxiIdWidth-1:0] stream;
    logic is_write;
    logic [1:0] resp;
    addr_t addr;
  } axi_err_info_t;

  logic access;
  logic write;
  logic read;
  logic addr_known;
  logic addr_writable;
  logic perf_hit;
  logic [$clog2(NumPerf)-1:0] perf_index;
  logic push_hit;
  logic overflow;

  logic [NumIrq-1:0] irq_status_d, irq_status_q;
  logic [NumIrq-1:0] irq_enable_d, irq_enable_q;
  logic irq_d, irq_q;
  logic [ApbDataWidth-1:0] fence_d, fence_q;
  cmd_err_info_t cmd_info_d, cmd_info_q;
  logic [ApbDataWidth-1:0] cmd_err_count_d, cmd_err_count_q;
  axi_err_info_t axi_info_d, axi_info_q;
  logic [ApbDataWidth-1:0] axi_err_count_d, axi_err_count_q;
  logic [NumIrq-1:0] irq_set;
  logic [NumIrq-1:0] irq_clear;

  // ADDRESS DECODE
  assign access = apb_psel_i && apb_penable_i;
  assign write = access && apb_pwrite_i;
  assign read = access && !apb_pwrite_i;

  assign perf_hit = (apb_paddr_i >= RegPerfBase) && (apb_paddr_i <= PerfLast)
      && (apb_paddr_i[1:0] == 2'b00);
  assign perf_index = apb_paddr_i[2+:$clog2(NumPerf)];

  always_comb begin
    addr_known = 1'b1;
    addr_writable = 1'b0;
    unique case (apb_paddr_i)
      RegId, RegStatus, RegCmdSpace, RegFence, RegCmdErrInfo, RegCmdErrCount: ;
      RegAxiErrInfo, RegAxiErrAddrLo, RegAxiErrAddrHi, RegAxiErrCount: ;
      RegQueryDone, RegPwrStatus: ;
      RegCmdPush, RegIrqStatus, RegIrqEnable, RegPerfClear: addr_writable = 1'b1;
      default: addr_known = perf_hit;
    endcase
  end

  assign apb_pready_o = 1'b1;
  assign apb_pslverr_o = access && (!addr_known || (apb_pwrite_i && !addr_writable) || overflow);

  // COMMAND PUSH
  assign push_hit = write && (apb_paddr_i == RegCmdPush);
  assign push_valid_o = push_hit;
  assign push_data_o = apb_pwdata_i;
  assign overflow = push_hit && !push_ready_i;

  assign perf_clear_o = write && (apb_paddr_i == RegPerfClear);

  // INTERRUPTS
  assign irq_set[IrqFence] = fence_valid_i;
  assign irq_set[IrqAxiErr] = axi_err_valid_i;
  assign irq_set[IrqCmdErr] = cmd_err_valid_i || overflow;
  assign irq_set[IrqQuery] = query_done_valid_i;
  assign irq_clear = (write && (apb_paddr_i == RegIrqStatus)) ? apb_pwdata_i[NumIrq-1:0] : '0;

  always_comb begin
    irq_status_d = (irq_status_q & ~irq_clear) | irq_set;
    irq_enable_d = irq_enable_q;
    if (write && (apb_paddr_i == RegIrqEnable)) irq_enable_d = apb_pwdata_i[NumIrq-1:0];
    irq_d = |(irq_status_d & irq_enable_d);
  end

  // FENCE
  assign fence_d = fence_valid_i ? fence_value_i : fence_q;

  // COMMAND ERROR CAPTURE
  // A decoder error follows the pop of its command's last word by two clocks,
  // and APB pushes are two clocks apart, so an overflow never lands in the
  // clock of a decoder error.
  always_comb begin
    cmd_info_d = cmd_info_q;
    if (irq_clear[IrqCmdErr]) cmd_info_d = '0;
    if (!cmd_info_d.valid) begin
      if (cmd_err_valid_i) begin
        cmd_info_d = '{valid: 1'b1, opcode: cmd_err_opcode_i, code: cmd_err_code_i};
      end else if (overflow) begin
        cmd_info_d = '{valid: 1'b1, opcode: '0, code: CERR_OVERFLOW};
      end
    end
    cmd_err_count_d = cmd_err_count_q + ApbDataWidth'(cmd_err_valid_i || overflow);
  end

  // AXI ERROR CAPTURE
  always_comb begin
    axi_info_d = axi_info_q;
    if (irq_clear[IrqAxiErr]) axi_info_d = '0;
    if (!axi_info_d.valid && axi_err_valid_i) begin
      axi_info_d = '{
          valid: 1'b1,
          stream: axi_err_i.stream,
          is_write: axi_err_i.is_write,
          resp: axi_err_i.resp,
          addr: axi_err_i.addr
      };
    end
    axi_err_count_d = axi_err_count_q + ApbDataWidth'(axi_err_valid_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q <= 1'b0;
      fence_q <= '0;
      cmd_info_q <= '0;
      cmd_err_count_q <= '0;
      axi_info_q <= '0;
      axi_err_count_q <= '0;
    end else begin
      irq_status_q <= irq_status_d;
      irq_enable_q <= irq_enable_d;
      irq_q <= irq_d;
      fence_q <= fence_d;
      cmd_info_q <= cmd_info_d;
      cmd_err_count_q <= cmd_err_count_d;
      axi_info_q <= axi_info_d;
      axi_err_count_q <= axi_err_count_d;
    end
  end

  assign irq_o = irq_q;

  // READ MUX
  always_comb begin
    apb_prdata_o = '0;
    if (read) begin
      unique case (apb_paddr_i)
        RegId: apb_prdata_o = IdValue;
        RegStatus: begin
          apb_prdata_o[0] = busy_i;
          apb_prdata_o[1] = (fifo_count_i == '0);
          apb_prdata_o[2] = (fifo_count_i == FifoCountWidth'(CmdFifoDepth));
          apb_prdata_o[3] = quiesce_i;
          apb_prdata_o[4] = surface_valid_i;
          apb_prdata_o[8+:NumCtx] = ctx_busy_i;
        end
        RegCmdSpace: apb_prdata_o = ApbDataWidth'(FifoCountWidth'(CmdFifoDepth) - fifo_count_i);
        RegIrqStatus: apb_prdata_o[NumIrq-1:0] = irq_status_q;
        RegIrqEnable: apb_prdata_o[NumIrq-1:0] = irq_enable_q;
        RegFence: apb_prdata_o = fence_q;
        RegCmdErrInfo: begin
          apb_prdata_o[7:0] = cmd_info_q.opcode;
          apb_prdata_o[11:8] = cmd_info_q.code;
          apb_prdata_o[InfoValidBit] = cmd_info_q.valid;
        end
        RegCmdErrCount: apb_prdata_o = cmd_err_count_q;
        RegAxiErrInfo: begin
          apb_prdata_o[3:0] = axi_info_q.stream;
          apb_prdata_o[4] = axi_info_q.is_write;
          apb_prdata_o[6:5] = axi_info_q.resp;
          apb_prdata_o[InfoValidBit] = axi_info_q.valid;
        end
        RegAxiErrAddrLo: apb_prdata_o = axi_info_q.addr[31:0];
        RegAxiErrAddrHi: apb_prdata_o[AddrWidth-33:0] = axi_info_q.addr[AddrWidth-1:32];
        RegAxiErrCount: apb_prdata_o = axi_err_count_q;
        RegQueryDone: apb_prdata_o[NumQuerySlots-1:0] = query_done_i;
        RegPwrStatus: apb_prdata_o[15:0] = pwr_status_i;
        default: if (perf_hit) apb_prdata_o = perf_i[perf_index];
      endcase
    end
  end

  // CHECKS
  `CZ_ASSERT_KNOWN(apb_irq_known, irq_o)
  `CZ_ASSERT(apb_push_only_when_written, push_valid_o |-> access && apb_pwrite_i)
  `CZ_ASSERT(apb_overflow_is_error, overflow |-> apb_pslverr_o)
  `CZ_ASSERT(apb_perf_index_range, perf_hit |-> 32'(perf_index) < NumPerf)
  `CZ_COVER(apb_cover_overflow, overflow)
  `CZ_ASSERT(apb_errors_apart, !(overflow && cmd_err_valid_i))

endmodule
