// =============================================================================
// blr_regs.sv : APB4 register block
// =============================================================================

`include "blr_assert.svh"

module blr_regs
  import blr_pkg::*;
#(
    parameter int unsigned ERR_PORTS = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // APB4 port
    input  logic                    apb_psel_i,
    input  logic                    apb_penable_i,
    input  logic                    apb_pwrite_i,
    input  logic [  APB_ADDR_W-1:0] apb_paddr_i,
    input  logic [  APB_DATA_W-1:0] apb_pwdata_i,
    input  logic [APB_DATA_W/8-1:0] apb_pstrb_i,
    // Every protection level is accepted, so PPROT is not decoded.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [             2:0] apb_pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [  APB_DATA_W-1:0] apb_prdata_o,
    output logic                    apb_pready_o,
    output logic                    apb_pslverr_o,

    // Configuration
    output logic                                       alloc_en_o,
    output logic                                       stash_en_o,
    output logic                                       scrub_en_o,
    output logic      [       PART_W-1:0]              stash_part_o,
    output logic      [SCRUB_INTVL_W-1:0]              scrub_interval_o,
    output logic      [   WAY_GROUPS-1:0]              gate_groups_o,
    output logic      [ SLEEP_IDLE_W-1:0]              sleep_idle_o,
    output node_map_t [     CLUSTERS-1:0]              node_map_o,
    output logic      [        PARTS-1:0][   WAYS-1:0] part_mask_o,
    output logic      [        PARTS-1:0][QUOTA_W-1:0] part_quota_o,

    // Status
    input logic       init_done_i,
    input pwr_state_e pwr_state_i,

    // Maintenance engine
    output logic                    maint_start_o,
    output maint_op_e               maint_op_o,
    output logic       [PART_W-1:0] maint_part_o,
    output line_addr_t              maint_addr_o,
    output set_t                    maint_set_o,
    output way_t                    maint_way_o,
    input  logic                    maint_ready_i,
    input  logic                    maint_busy_i,
    input  logic                    maint_done_i,
    input  logic                    core_run_i,

    // Partition monitors
    input logic [PARTS-1:0][ QUOTA_W-1:0] part_occ_i,
    input logic [PARTS-1:0][BW_CNT_W-1:0] part_bw_rd_i,
    input logic [PARTS-1:0][BW_CNT_W-1:0] part_bw_wr_i,

    // Errors and events
    input err_report_t [ERR_PORTS-1:0]                err_i,
    input logic        [   EVENTS-1:0][EVT_INC_W-1:0] evt_inc_i,

    output logic irq_o
);

  // ===========================================================================
  // Address map
  // ===========================================================================
  localparam logic [APB_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [APB_ADDR_W-1:0] ADDR_CTRL = 12'h004;
  localparam logic [APB_ADDR_W-1:0] ADDR_STATUS = 12'h008;
  localparam logic [APB_ADDR_W-1:0] ADDR_STASH_PART = 12'h00C;
  localparam logic [APB_ADDR_W-1:0] ADDR_SCRUB_INTVL = 12'h010;
  localparam logic [APB_ADDR_W-1:0] ADDR_PWR_CFG = 12'h014;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_CMD = 12'h018;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_LO = 12'h01C;
  localparam logic [APB_ADDR_W-1:0] ADDR_MAINT_ADDR_HI = 12'h020;
  localparam logic [APB_ADDR_W-1:0] ADDR_NODE_MAP = 12'h040;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_MASK = 12'h080;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_QUOTA = 12'h100;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_OCC = 12'h180;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_BW_RD = 12'h200;
  localparam logic [APB_ADDR_W-1:0] ADDR_PART_BW_WR = 12'h280;
  localparam logic [APB_ADDR_W-1:0] ADDR_ERR_LOG = 12'h300;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h340;
  localparam logic [APB_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h344;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVT_CNT = 12'h400;
  localparam logic [APB_ADDR_W-1:0] ADDR_EVT_CTRL = 12'h480;

  localparam logic [APB_DATA_W-1:0] ID_VALUE = 32'h424C_5201;

  // Register array strides in address bits above the word offset
  localparam int unsigned WORD_LSB = 2;
  localparam int unsigned NODE_MAP_LSB = WORD_LSB + $clog2(CLUSTERS);
  localparam int unsigned PART_LSB = WORD_LSB + $clog2(PARTS);
  localparam int unsigned EVT_LSB = WORD_LSB + $clog2(EVENTS);
  localparam int unsigned ERR_LOG_LSB = 4;
  localparam int unsigned ERR_CLASS_LSB = ERR_LOG_LSB + 2;
  localparam int unsigned INDEX_W = 5;
  localparam logic [APB_ADDR_W-NODE_MAP_LSB-1:0] NODE_MAP_BASE =
      ADDR_NODE_MAP[APB_ADDR_W-1:NODE_MAP_LSB];
  localparam logic [APB_ADDR_W-EVT_LSB-1:0] EVT_CNT_BASE = ADDR_EVT_CNT[APB_ADDR_W-1:EVT_LSB];
  localparam int unsigned ERR_INDEX_W = ERR_CLASS_LSB - ERR_LOG_LSB;

  localparam int unsigned MAINT_ADDR_LO_W = 32;
  localparam int unsigned MAINT_SET_LSB = 16;
  localparam int unsigned MAINT_SET_FIELD_W = 12;
  localparam int unsigned MAINT_WAY_LSB = 28;
  localparam int unsigned MAINT_PART_LSB = 8;
  localparam int unsigned MAINT_BUSY_BIT = 31;
  localparam int unsigned SLEEP_IDLE_LSB = 8;
  localparam int unsigned NODE_VALID_BIT = 31;
  localparam int unsigned ERR_TYPE_LSB = 4;
  localparam int unsigned ERR_SYNDROME_LSB = 8;
  localparam int unsigned ERR_COUNT_LSB = 16;
  localparam int unsigned ERR_COUNT_W = 16;
  localparam int unsigned ERR_WAY_LSB = 16;
  localparam int unsigned STATUS_PWR_LSB = 2;
  localparam int unsigned STATUS_MAINT_BIT = 4;
  localparam int unsigned EVT_CLEAR_BIT = 1;

  // ===========================================================================
  // Reset values
  // ===========================================================================
  localparam logic [PART_W-1:0] STASH_PART_RESET = 5'd31;
  localparam logic [SCRUB_INTVL_W-1:0] SCRUB_INTVL_RESET = 24'h01_0000;
  localparam logic [WAY_GROUPS-1:0] GATE_GROUPS_RESET = 4'hC;
  localparam logic [SLEEP_IDLE_W-1:0] SLEEP_IDLE_RESET = 8'd64;
  localparam logic [WAYS-1:0] PART_MASK_RESET = 16'hFFFF;
  localparam logic [QUOTA_W-1:0] PART_QUOTA_RESET = 17'd32768;

  // ===========================================================================
  // Error classes and interrupt bits
  // ===========================================================================
  localparam int unsigned ERR_CLASSES = 3;
  localparam int unsigned CLASS_CORRECTED = 0;
  localparam int unsigned CLASS_FATAL = 1;
  localparam int unsigned CLASS_PROTOCOL = 2;

  localparam int unsigned IRQS = 5;
  localparam int unsigned IRQ_MAINT_DONE = 3;
  localparam int unsigned IRQ_PWR_CHANGE = 4;

  localparam int unsigned ERR_SUM_W = $clog2(ERR_PORTS + 1);
  localparam int unsigned EVT_SUM_W = ((ERR_SUM_W > EVT_INC_W) ? ERR_SUM_W : EVT_INC_W) + 1;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_CTRL,
    REG_STATUS,
    REG_STASH_PART,
    REG_SCRUB_INTVL,
    REG_PWR_CFG,
    REG_MAINT_CMD,
    REG_MAINT_ADDR_LO,
    REG_MAINT_ADDR_HI,
    REG_NODE_MAP,
    REG_PART_MASK,
    REG_PART_QUOTA,
    REG_PART_OCC,
    REG_PART_BW_RD,
    REG_PART_BW_WR,
    REG_ERR_STATUS,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_ERR_LOC,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_EVT_CNT,
    REG_EVT_CTRL
  } reg_e;

  function automatic logic [ERR_CLASSES-1:0] err_class(input err_type_e etype);
    case (etype)
      ERR_TAG_CE, ERR_SF_CE, ERR_DATA_CE: return ERR_CLASSES'(1 << CLASS_CORRECTED);
      ERR_TAG_UE, ERR_SF_UE, ERR_DATA_UE, ERR_AXI_RRESP, ERR_AXI_BRESP, ERR_POISON_IN:
      return ERR_CLASSES'(1 << CLASS_FATAL);
      ERR_AXI_BAD_ID, ERR_BAD_REQ, ERR_BAD_RSP, ERR_BAD_DAT:
      return ERR_CLASSES'(1 << CLASS_PROTOCOL);
      default: return '0;
    endcase
  endfunction

  // The way has a meaning only for array errors
  function automatic logic err_has_way(input err_type_e etype);
    return etype inside {ERR_TAG_CE, ERR_TAG_UE, ERR_SF_CE, ERR_SF_UE, ERR_DATA_CE, ERR_DATA_UE};
  endfunction

  // A bad flit carries its reason and node, or its home ID
  function automatic logic err_has_syndrome(input err_type_e etype);
    return err_has_way(etype) || (etype inside {ERR_BAD_REQ, ERR_BAD_RSP, ERR_BAD_DAT});
  endfunction

  function automatic logic writable(input reg_e sel);
    case (sel)
      REG_CTRL, REG_STASH_PART, REG_SCRUB_INTVL, REG_PWR_CFG, REG_MAINT_CMD, REG_MAINT_ADDR_LO,
      REG_MAINT_ADDR_HI, REG_NODE_MAP, REG_PART_MASK, REG_PART_QUOTA, REG_ERR_STATUS,
      REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_EVT_CTRL:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Signals
  // ===========================================================================
  logic                                             access;
  reg_e                                             reg_sel;
  logic        [      INDEX_W-1:0]                  reg_index;
  logic        [  ERR_INDEX_W-1:0]                  err_index;
  logic                                             maint_busy;
  logic                                             write_legal;
  logic                                             error;
  logic                                             write;
  logic        [   APB_DATA_W-1:0]                  read_data;

  logic                                             pready_q;
  logic                                             pslverr_q;
  logic        [   APB_DATA_W-1:0]                  prdata_q;

  logic                                             alloc_en_q;
  logic                                             stash_en_q;
  logic                                             scrub_en_q;
  logic        [       PART_W-1:0]                  stash_part_q;
  logic        [SCRUB_INTVL_W-1:0]                  scrub_interval_q;
  logic        [   WAY_GROUPS-1:0]                  gate_groups_q;
  logic        [ SLEEP_IDLE_W-1:0]                  sleep_idle_q;
  node_map_t   [     CLUSTERS-1:0]                  node_map_q;
  logic        [        PARTS-1:0][       WAYS-1:0] part_mask_q;
  logic        [        PARTS-1:0][    QUOTA_W-1:0] part_quota_q;

  logic                                             maint_pending_q;
  maint_op_e                                        maint_op_q;
  logic        [       PART_W-1:0]                  maint_part_q;
  line_addr_t                                       maint_addr_q;
  logic        [MAINT_SET_FIELD_W-1:0]              maint_set_q;
  way_t                                             maint_way_q;

  logic        [         IRQS-1:0]                  irq_status_q;
  logic        [         IRQS-1:0]                  irq_enable_q;
  logic        [         IRQS-1:0]                  irq_set;
  logic                                             irq_q;
  pwr_state_e                                       pwr_state_q;

  logic                                             evt_freeze_q;
  logic                                             evt_clear;

  logic        [    ERR_PORTS-1:0][ERR_CLASSES-1:0] port_class;
  logic        [  ERR_CLASSES-1:0][  ERR_PORTS-1:0] class_hit;
  logic        [  ERR_CLASSES-1:0]                  log_valid;
  logic        [  ERR_CLASSES-1:0]                  log_overflow;
  err_report_t [  ERR_CLASSES-1:0]                  log_first;
  logic        [  ERR_CLASSES-1:0][ERR_COUNT_W-1:0] log_count;
  logic        [  ERR_CLASSES-1:0]                  log_event;
  logic        [  ERR_CLASSES-1:0]                  log_clear;
  logic        [    ERR_SUM_W-1:0]                  err_total;

  logic        [       EVENTS-1:0][  EVT_SUM_W-1:0] evt_inc;
  logic        [       EVENTS-1:0][           31:0] evt_count;

  // ===========================================================================
  // Address decode
  // ===========================================================================
  always_comb begin
    reg_sel   = REG_NONE;
    reg_index = '0;
    if (apb_paddr_i[WORD_LSB-1:0] == '0) begin
      case (apb_paddr_i)
        ADDR_ID:            reg_sel = REG_ID;
        ADDR_CTRL:          reg_sel = REG_CTRL;
        ADDR_STATUS:        reg_sel = REG_STATUS;
        ADDR_STASH_PART:    reg_sel = REG_STASH_PART;
        ADDR_SCRUB_INTVL:   reg_sel = REG_SCRUB_INTVL;
        ADDR_PWR_CFG:       reg_sel = REG_PWR_CFG;
        ADDR_MAINT_CMD:     reg_sel = REG_MAINT_CMD;
        ADDR_MAINT_ADDR_LO: reg_sel = REG_MAINT_ADDR_LO;
        ADDR_MAINT_ADDR_HI: reg_sel = REG_MAINT_ADDR_HI;
        ADDR_IRQ_STATUS:    reg_sel = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE:    reg_sel = REG_IRQ_ENABLE;
        ADDR_EVT_CTRL:      reg_sel = REG_EVT_CTRL;
        default: begin
          if (apb_paddr_i[APB_ADDR_W-1:NODE_MAP_LSB] == NODE_MAP_BASE) begin
            reg_sel   = REG_NODE_MAP;
            reg_index = INDEX_W'(apb_paddr_i[NODE_MAP_LSB-1:WORD_LSB]);
          end else if (apb_paddr_i[APB_ADDR_W-1:EVT_LSB] == EVT_CNT_BASE) begin
            reg_sel   = REG_EVT_CNT;
            reg_index = INDEX_W'(apb_paddr_i[EVT_LSB-1:WORD_LSB]);
          end else if (apb_paddr_i[APB_ADDR_W-1:ERR_CLASS_LSB] ==
                       ADDR_ERR_LOG[APB_ADDR_W-1:ERR_CLASS_LSB] &&
                       apb_paddr_i[ERR_CLASS_LSB-1:ERR_LOG_LSB] < 2'(ERR_CLASSES)) begin
            reg_index = INDEX_W'(apb_paddr_i[ERR_CLASS_LSB-1:ERR_LOG_LSB]);
            case (apb_paddr_i[ERR_LOG_LSB-1:WORD_LSB])
              2'd0:    reg_sel = REG_ERR_STATUS;
              2'd1:    reg_sel = REG_ERR_ADDR_LO;
              2'd2:    reg_sel = REG_ERR_ADDR_HI;
              default: reg_sel = REG_ERR_LOC;
            endcase
          end else begin
            reg_index = INDEX_W'(apb_paddr_i[PART_LSB-1:WORD_LSB]);
            case (apb_paddr_i[APB_ADDR_W-1:PART_LSB])
              ADDR_PART_MASK[APB_ADDR_W-1:PART_LSB]:  reg_sel = REG_PART_MASK;
              ADDR_PART_QUOTA[APB_ADDR_W-1:PART_LSB]: reg_sel = REG_PART_QUOTA;
              ADDR_PART_OCC[APB_ADDR_W-1:PART_LSB]:   reg_sel = REG_PART_OCC;
              ADDR_PART_BW_RD[APB_ADDR_W-1:PART_LSB]: reg_sel = REG_PART_BW_RD;
              ADDR_PART_BW_WR[APB_ADDR_W-1:PART_LSB]: reg_sel = REG_PART_BW_WR;
              default:                                reg_sel = REG_NONE;
            endcase
          end
        end
      endcase
    end
  end

  // ===========================================================================
  // Access check
  // ===========================================================================
  // Writes to the maintenance registers are ignored from the command write
  // until the engine drops busy, so that a running operation never sees them
  // change. They complete without an error. While the core is stopped or the
  // flush for OFF runs, only a held command locks them.
  logic maint_locked;
  logic maint_go;

  assign err_index = reg_index[ERR_INDEX_W-1:0];
  assign maint_busy = maint_busy_i | maint_pending_q;
  assign access = apb_psel_i & apb_penable_i & ~pready_q;

  assign write_legal = writable(reg_sel) && apb_pstrb_i == '1;
  assign maint_locked = (maint_pending_q || (maint_busy_i && core_run_i)) &&
      (reg_sel inside {REG_MAINT_CMD, REG_MAINT_ADDR_LO, REG_MAINT_ADDR_HI});

  assign error = (reg_sel == REG_NONE) || (apb_pwrite_i && !write_legal);
  assign write = access && apb_pwrite_i && !error && !maint_locked;

  // Operation codes 5 to 7 are stored but start nothing
  assign maint_go = write && reg_sel == REG_MAINT_CMD &&
      apb_pwdata_i[$bits(maint_op_e)-1:0] != MAINT_NONE &&
      apb_pwdata_i[$bits(maint_op_e)-1:0] <= MAINT_FLUSH;

  // ===========================================================================
  // Read mux
  // ===========================================================================
  always_comb begin
    read_data = '0;
    case (reg_sel)
      REG_ID: read_data = ID_VALUE;
      REG_CTRL: read_data[2:0] = {scrub_en_q, stash_en_q, alloc_en_q};
      REG_STATUS: begin
        read_data[0]                                  = init_done_i;
        read_data[STATUS_PWR_LSB+:$bits(pwr_state_e)] = pwr_state_i;
        read_data[STATUS_MAINT_BIT]                   = maint_busy;
      end
      REG_STASH_PART: read_data[PART_W-1:0] = stash_part_q;
      REG_SCRUB_INTVL: read_data[SCRUB_INTVL_W-1:0] = scrub_interval_q;
      REG_PWR_CFG: begin
        read_data[WAY_GROUPS-1:0]               = gate_groups_q;
        read_data[SLEEP_IDLE_LSB+:SLEEP_IDLE_W] = sleep_idle_q;
      end
      REG_MAINT_CMD: begin
        read_data[$bits(maint_op_e)-1:0]  = maint_op_q;
        read_data[MAINT_PART_LSB+:PART_W] = maint_part_q;
        read_data[MAINT_BUSY_BIT]         = maint_busy;
      end
      REG_MAINT_ADDR_LO: read_data = maint_addr_q[MAINT_ADDR_LO_W-1:0];
      REG_MAINT_ADDR_HI: begin
        read_data[LA_W-MAINT_ADDR_LO_W-1:0] = maint_addr_q[LA_W-1:MAINT_ADDR_LO_W];
        read_data[MAINT_SET_LSB+:MAINT_SET_FIELD_W] = maint_set_q;
        read_data[MAINT_WAY_LSB+:WAY_W]     = maint_way_q;
      end
      REG_NODE_MAP: begin
        read_data[NODE_W-1:0]    = node_map_q[reg_index[$clog2(CLUSTERS)-1:0]].node;
        read_data[NODE_VALID_BIT] = node_map_q[reg_index[$clog2(CLUSTERS)-1:0]].valid;
      end
      REG_PART_MASK: read_data[WAYS-1:0] = part_mask_q[reg_index];
      REG_PART_QUOTA: read_data[QUOTA_W-1:0] = part_quota_q[reg_index];
      REG_PART_OCC: read_data[QUOTA_W-1:0] = part_occ_i[reg_index];
      REG_PART_BW_RD: read_data = part_bw_rd_i[reg_index];
      REG_PART_BW_WR: read_data = part_bw_wr_i[reg_index];
      REG_ERR_STATUS: begin
        read_data[0]                               = log_valid[err_index];
        read_data[1]                               = log_overflow[err_index];
        read_data[ERR_TYPE_LSB+:$bits(err_type_e)] = log_first[err_index].etype;
        if (err_has_syndrome(log_first[err_index].etype)) begin
          read_data[ERR_SYNDROME_LSB+:8] = log_first[err_index].syndrome;
        end
        read_data[ERR_COUNT_LSB+:ERR_COUNT_W]      = log_count[err_index];
      end
      REG_ERR_ADDR_LO: read_data = log_first[err_index].addr[MAINT_ADDR_LO_W-1:0];
      REG_ERR_ADDR_HI:
      read_data[LA_W-MAINT_ADDR_LO_W-1:0] = log_first[err_index].addr[LA_W-1:MAINT_ADDR_LO_W];
      REG_ERR_LOC: begin
        read_data[SET_W-1:0]          = log_first[err_index].set;
        if (err_has_way(log_first[err_index].etype)) begin
          read_data[ERR_WAY_LSB+:WAY_W] = log_first[err_index].way;
        end
      end
      REG_IRQ_STATUS: read_data[IRQS-1:0] = irq_status_q;
      REG_IRQ_ENABLE: read_data[IRQS-1:0] = irq_enable_q;
      REG_EVT_CNT: read_data = evt_count[reg_index[$clog2(EVENTS)-1:0]];
      REG_EVT_CTRL: read_data[0] = evt_freeze_q;
      default: ;
    endcase
  end

  // ===========================================================================
  // APB response
  // ===========================================================================
  // One wait state: the access is decoded in the first ACCESS cycle and the
  // registered response completes it in the second.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access;
      pslverr_q <= access && error;
      prdata_q  <= (access && !apb_pwrite_i && !error) ? read_data : '0;
    end
  end

  assign apb_pready_o  = pready_q;
  assign apb_pslverr_o = pslverr_q;
  assign apb_prdata_o  = prdata_q;

  // ===========================================================================
  // Configuration registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_en_q       <= 1'b1;
      stash_en_q       <= 1'b1;
      scrub_en_q       <= 1'b0;
      stash_part_q     <= STASH_PART_RESET;
      scrub_interval_q <= SCRUB_INTVL_RESET;
      gate_groups_q    <= GATE_GROUPS_RESET;
      sleep_idle_q     <= SLEEP_IDLE_RESET;
    end else if (write) begin
      case (reg_sel)
        REG_CTRL: begin
          alloc_en_q <= apb_pwdata_i[0];
          stash_en_q <= apb_pwdata_i[1];
          scrub_en_q <= apb_pwdata_i[2];
        end
        REG_STASH_PART: stash_part_q <= apb_pwdata_i[PART_W-1:0];
        REG_SCRUB_INTVL: scrub_interval_q <= apb_pwdata_i[SCRUB_INTVL_W-1:0];
        REG_PWR_CFG: begin
          gate_groups_q <= apb_pwdata_i[WAY_GROUPS-1:0];
          sleep_idle_q  <= apb_pwdata_i[SLEEP_IDLE_LSB+:SLEEP_IDLE_W];
        end
        default: ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned cluster = 0; cluster < CLUSTERS; cluster++) begin
        node_map_q[cluster] <= '{valid: 1'b1, node: NODE_W'(cluster)};
      end
    end else if (write && reg_sel == REG_NODE_MAP) begin
      node_map_q[reg_index[$clog2(CLUSTERS)-1:0]] <=
          '{valid: apb_pwdata_i[NODE_VALID_BIT], node: apb_pwdata_i[NODE_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_mask_q  <= {PARTS{PART_MASK_RESET}};
      part_quota_q <= {PARTS{PART_QUOTA_RESET}};
    end else if (write) begin
      if (reg_sel == REG_PART_MASK) begin
        part_mask_q[reg_index] <= apb_pwdata_i[WAYS-1:0];
      end
      if (reg_sel == REG_PART_QUOTA) begin
        part_quota_q[reg_index] <= apb_pwdata_i[QUOTA_W-1:0];
      end
    end
  end

  assign alloc_en_o       = alloc_en_q;
  assign stash_en_o       = stash_en_q;
  assign scrub_en_o       = scrub_en_q;
  assign stash_part_o     = stash_part_q;
  assign scrub_interval_o = scrub_interval_q;
  assign gate_groups_o    = gate_groups_q;
  assign sleep_idle_o     = sleep_idle_q;
  assign node_map_o       = node_map_q;
  assign part_mask_o      = part_mask_q;
  assign part_quota_o     = part_quota_q;

  // ===========================================================================
  // Maintenance command
  // ===========================================================================
  // A start is held while the core clock is stopped or about to stop, or the
  // flush for OFF runs, and is delivered once the link front runs again and
  // the engine is free. After OFF that is the end of the initialization
  // sweep, so the engine never walks scrambled tags. A drain request that
  // rises in the cycle of the start drops the engine's ready, and the command
  // stays held until the drain is done.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_pending_q <= 1'b0;
      maint_op_q      <= MAINT_NONE;
      maint_part_q    <= '0;
      maint_addr_q    <= '0;
      maint_set_q     <= '0;
      maint_way_q     <= '0;
    end else begin
      if (maint_go) begin
        maint_pending_q <= 1'b1;
      end else if (maint_start_o) begin
        maint_pending_q <= 1'b0;
      end
      if (write) begin
        case (reg_sel)
          REG_MAINT_CMD: begin
            maint_op_q   <= maint_op_e'(apb_pwdata_i[$bits(maint_op_e)-1:0]);
            maint_part_q <= apb_pwdata_i[MAINT_PART_LSB+:PART_W];
          end
          REG_MAINT_ADDR_LO: maint_addr_q[MAINT_ADDR_LO_W-1:0] <= apb_pwdata_i;
          REG_MAINT_ADDR_HI: begin
            maint_addr_q[LA_W-1:MAINT_ADDR_LO_W] <= apb_pwdata_i[LA_W-MAINT_ADDR_LO_W-1:0];
            maint_set_q <= apb_pwdata_i[MAINT_SET_LSB+:MAINT_SET_FIELD_W];
            maint_way_q                          <= apb_pwdata_i[MAINT_WAY_LSB+:WAY_W];
          end
          default:           ;
        endcase
      end
    end
  end

  assign maint_start_o = maint_pending_q && core_run_i && !maint_busy_i && init_done_i &&
      maint_ready_i;
  assign maint_op_o    = maint_op_q;
  assign maint_part_o  = maint_part_q;
  assign maint_addr_o  = maint_addr_q;
  assign maint_set_o   = maint_set_q[SET_W-1:0];
  assign maint_way_o   = maint_way_q;

  // ===========================================================================
  // Error logs
  // ===========================================================================
  always_comb begin
    for (int unsigned port = 0; port < ERR_PORTS; port++) begin
      port_class[port] = err_i[port].valid ? err_class(err_i[port].etype) : '0;
      for (int unsigned class_index = 0; class_index < ERR_CLASSES; class_index++) begin
        class_hit[class_index][port] = port_class[port][class_index];
      end
    end
  end

  for (genvar class_index = 0; class_index < ERR_CLASSES; class_index++) begin : g_log
    assign log_clear[class_index] = write && reg_sel == REG_ERR_STATUS &&
                                    err_index == ERR_INDEX_W'(class_index) && apb_pwdata_i[0];

    blr_regs_err_log #(
        .PORTS  (ERR_PORTS),
        .COUNT_W(ERR_COUNT_W)
    ) u_log (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .err_i     (err_i),
        .hit_i     (class_hit[class_index]),
        .clear_i   (log_clear[class_index]),
        .valid_o   (log_valid[class_index]),
        .overflow_o(log_overflow[class_index]),
        .first_o   (log_first[class_index]),
        .count_o   (log_count[class_index]),
        .event_o   (log_event[class_index])
    );
  end

  // ===========================================================================
  // Interrupts
  // ===========================================================================
  always_comb begin
    irq_set                  = '0;
    irq_set[ERR_CLASSES-1:0] = log_event;
    irq_set[IRQ_MAINT_DONE]  = maint_done_i;
    irq_set[IRQ_PWR_CHANGE]  = pwr_state_i != pwr_state_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_q        <= 1'b0;
      pwr_state_q  <= PWR_ON;
    end else begin
      pwr_state_q <= pwr_state_i;
      irq_q       <= |(irq_status_q & irq_enable_q);
      if (write && reg_sel == REG_IRQ_STATUS) begin
        irq_status_q <= (irq_status_q & ~apb_pwdata_i[IRQS-1:0]) | irq_set;
      end else begin
        irq_status_q <= irq_status_q | irq_set;
      end
      if (write && reg_sel == REG_IRQ_ENABLE) begin
        irq_enable_q <= apb_pwdata_i[IRQS-1:0];
      end
    end
  end

  assign irq_o = irq_q;

  // ===========================================================================
  // Event counters
  // ===========================================================================
  // EVT_CNT[EVT_ERROR] also counts every report on the error ports.
  always_comb begin
    err_total = '0;
    for (int unsigned port = 0; port < ERR_PORTS; port++) begin
      err_total += ERR_SUM_W'(err_i[port].valid);
    end
    for (int unsigned event_index = 0; event_index < EVENTS; event_index++) begin
      evt_inc[event_index] = EVT_SUM_W'(evt_inc_i[event_index]);
    end
    evt_inc[EVT_ERROR] = EVT_SUM_W'(evt_inc_i[EVT_ERROR]) + EVT_SUM_W'(err_total);
  end

  assign evt_clear = write && reg_sel == REG_EVT_CTRL && apb_pwdata_i[EVT_CLEAR_BIT];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_freeze_q <= 1'b0;
    end else if (write && reg_sel == REG_EVT_CTRL) begin
      evt_freeze_q <= apb_pwdata_i[0];
    end
  end

  blr_regs_events #(
      .COUNTERS (EVENTS),
      .INC_W    (EVT_SUM_W),
      .COUNTER_W(32)
  ) u_events (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .inc_i   (evt_inc),
      .freeze_i(evt_freeze_q),
      .clear_i (evt_clear),
      .count_o (evt_count)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic [APB_ADDR_W+APB_DATA_W+APB_DATA_W/8:0] apb_command;
  assign apb_command = {apb_paddr_i, apb_pwrite_i, apb_pwdata_i, apb_pstrb_i};

  // The macros read rst_ni in disable iff, which Verilator counts as a
  // synchronous use of the asynchronous reset.
  /* verilator lint_off SYNCASYNCNET */
  `BLR_ASSERT(SetupBeforeAccess_A, !(apb_psel_i && apb_penable_i) || $past(apb_psel_i))
  `BLR_ASSERT(StableInAccess_A, !(apb_psel_i && apb_penable_i) || $stable(apb_command))
  `BLR_ASSERT(ReadyOnlyInAccess_A, !apb_pready_o || (apb_psel_i && apb_penable_i))
  `BLR_ASSERT(ErrorOnlyWithReady_A, !apb_pslverr_o || apb_pready_o)
  `BLR_ASSERT(StartOnlyWhenIdle_A, !maint_start_o || !maint_busy_i)
  `BLR_ASSERT(StartHeldWhileStopped_A, maint_pending_q && !core_run_i |=> maint_pending_q)
  `BLR_ASSERT(StartHasOperation_A,
              !maint_start_o || (maint_op_o != MAINT_NONE && maint_op_o <= MAINT_FLUSH))
  `BLR_ASSERT_KNOWN(ErrValidKnown_A, err_valid_vector(err_i))
  `BLR_ASSERT(ErrHasType_A, (err_valid_vector(err_i) & ~class_union(class_hit)) == '0)
  `BLR_ASSERT_KNOWN(IrqKnown_A, irq_o)
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic [ERR_PORTS-1:0] err_valid_vector(
      input err_report_t [ERR_PORTS-1:0] reports);
    for (int unsigned port = 0; port < ERR_PORTS; port++) begin
      err_valid_vector[port] = reports[port].valid;
    end
  endfunction

  function automatic logic [ERR_PORTS-1:0] class_union(
      input logic [ERR_CLASSES-1:0][ERR_PORTS-1:0] hits);
    class_union = '0;
    for (int unsigned class_index = 0; class_index < ERR_CLASSES; class_index++) begin
      class_union |= hits[class_index];
    end
  endfunction

endmodule
