// AXI4-Lite register port and the register bank of the queues and interrupts.
module kfec_csr
  import kfec_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // AXI4-LITE SUBORDINATE
    input  logic                   s_axil_awvalid_i,
    output logic                   s_axil_awready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_awaddr_i,
    input  logic [            2:0] s_axil_awprot_i,
    input  logic                   s_axil_wvalid_i,
    output logic                   s_axil_wready_o,
    input  logic [AXIL_DATA_W-1:0] s_axil_wdata_i,
    input  logic [AXIL_STRB_W-1:0] s_axil_wstrb_i,
    output logic                   s_axil_bvalid_o,
    input  logic                   s_axil_bready_i,
    output logic [            1:0] s_axil_bresp_o,
    input  logic                   s_axil_arvalid_i,
    output logic                   s_axil_arready_o,
    input  logic [AXIL_ADDR_W-1:0] s_axil_araddr_i,
    input  logic [            2:0] s_axil_arprot_i,
    output logic                   s_axil_rvalid_o,
    input  logic                   s_axil_rready_i,
    output logic [AXIL_DATA_W-1:0] s_axil_rdata_o,
    output logic [            1:0] s_axil_rresp_o,

    // POWER CONTROL
    input  logic csr_port_close_i,
    output logic csr_port_idle_o,
    output logic csr_access_pending_o,

    // QUEUE CONFIGURATION AND COMMANDS
    output logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] csr_sched_sq_base_o,
    output logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] csr_sched_cq_base_o,
    output logic              [NUM_QUEUES-1:0][RING_LOG2_W-1:0] csr_sched_sq_log2_o,
    output logic              [NUM_QUEUES-1:0][RING_LOG2_W-1:0] csr_sched_cq_log2_o,
    output logic              [NUM_QUEUES-1:0]                  csr_sched_ring_write_o,
    output logic              [NUM_QUEUES-1:0]                  csr_sched_sq_tail_write_o,
    output logic              [NUM_QUEUES-1:0]                  csr_sched_cq_head_write_o,
    output logic              [SQ_INDEX_W-1:0]                  csr_sched_index_o,
    output logic              [NUM_QUEUES-1:0]                  csr_sched_ctrl_write_o,
    output logic                                                csr_sched_ctrl_enable_o,
    output logic                                                csr_sched_ctrl_abort_o,
    input  kfec_queue_state_e [NUM_QUEUES-1:0]                  sched_csr_state_i,
    input  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_sq_head_i,
    input  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_sq_tail_i,
    input  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_cq_head_i,
    input  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_cq_tail_i,
    input  logic              [NUM_QUEUES-1:0][IN_FLIGHT_W-1:0] sched_csr_in_flight_i,
    input  logic              [NUM_QUEUES-1:0][  DROPPED_W-1:0] sched_csr_dropped_i,
    input  logic              [NUM_QUEUES-1:0]                  sched_csr_phase_i,
    input  logic              [NUM_QUEUES-1:0][     ADDR_W-1:0] sched_csr_err_addr_i,
    input  logic              [NUM_QUEUES-1:0][ ERR_KIND_W-1:0] sched_csr_err_kind_i,
    input  logic              [NUM_QUEUES-1:0][ SQ_INDEX_W-1:0] sched_csr_err_index_i,
    input  logic              [NUM_QUEUES-1:0]                  sched_csr_err_valid_i,

    // LOG-MAP CORRECTION TABLES
    output kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] csr_fetch_logmap_o,

    // INTERRUPT CONFIGURATION
    output logic [     IRQ_W-1:0]                   csr_irq_enable_o,
    output logic [     IRQ_W-1:0]                   csr_irq_clear_o,
    output logic [NUM_QUEUES-1:0][COAL_COUNT_W-1:0] csr_irq_coal_count_o,
    output logic [NUM_QUEUES-1:0][COAL_TIMER_W-1:0] csr_irq_coal_timer_o,
    input  logic [     IRQ_W-1:0]                   irq_csr_status_i,

    // RETIRED COMPLETION ENTRIES
    input logic                    sched_csr_retire_valid_i,
    input logic      [QUEUE_W-1:0] sched_csr_retire_queue_i,
    input kfec_cqe_t               sched_csr_retire_entry_i
);

  localparam int unsigned SQ_ALIGN = 6;  // 64-byte descriptors
  localparam int unsigned CQ_ALIGN = 4;  // 16-byte completion entries
  localparam int unsigned WORD = 32;
  localparam int unsigned QUEUE_OFFSET_W = 7;  // 0x80 bytes per queue
  localparam int unsigned NUM_STATS = 5;  // counters per queue
  localparam int unsigned STAT_INDEX_W = 3;

  localparam logic [WORD-1:0] ID_VALUE = 32'h4B46_4543;
  localparam logic [WORD-1:0] VERSION_VALUE = 32'h0001_0002;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2_MIN = 4'd1;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2_MAX = 4'd8;
  localparam logic [RING_LOG2_W-1:0] RING_LOG2_RESET = RING_LOG2_MIN;

  // GLOBAL ADDRESSES
  localparam logic [AXIL_ADDR_W-1:0] ADDR_ID = 12'h000;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_VERSION = 12'h004;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_STATUS = 12'h010;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_IRQ_ENABLE = 12'h014;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOGMAP_FIRST = 12'h020;
  localparam logic [AXIL_ADDR_W-1:0] ADDR_LOGMAP_LAST = 12'h02C;

  // QUEUE OFFSETS
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_SQ_BASE_LO = 7'h00;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_SQ_BASE_HI = 7'h04;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_CQ_BASE_LO = 7'h08;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_CQ_BASE_HI = 7'h0C;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_RING_SIZE = 7'h10;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_SQ_TAIL = 7'h14;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_SQ_HEAD = 7'h18;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_CQ_TAIL = 7'h1C;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_CQ_HEAD = 7'h20;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_CTRL = 7'h24;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_STATUS = 7'h28;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_COAL_COUNT = 7'h2C;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_COAL_TIMER = 7'h30;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_ERR_ADDR_LO = 7'h34;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_ERR_ADDR_HI = 7'h38;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_ERR_INFO = 7'h3C;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_STAT_FIRST = 7'h40;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_STAT_LAST = 7'h50;
  localparam logic [QUEUE_OFFSET_W-1:0] OFFSET_STAT_CLEAR = 7'h7C;

  // FIELDS
  localparam int unsigned RING_SQ_LSB = 0;
  localparam int unsigned RING_CQ_LSB = 8;
  localparam int unsigned CTRL_ENABLE = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned STATUS_IN_FLIGHT_LSB = 4;
  localparam int unsigned STATUS_DROPPED_LSB = 8;
  localparam int unsigned STATUS_PHASE = 16;
  localparam int unsigned ERR_KIND_LSB = 8;
  localparam int unsigned ERR_VALID = 31;
  localparam int unsigned STAT_CLEAR_BIT = 0;

  typedef enum logic [4:0] {
    REG_NONE,
    REG_ID,
    REG_VERSION,
    REG_IRQ_STATUS,
    REG_IRQ_ENABLE,
    REG_SQ_BASE_LO,
    REG_SQ_BASE_HI,
    REG_CQ_BASE_LO,
    REG_CQ_BASE_HI,
    REG_RING_SIZE,
    REG_SQ_TAIL,
    REG_SQ_HEAD,
    REG_CQ_TAIL,
    REG_CQ_HEAD,
    REG_CTRL,
    REG_STATUS,
    REG_COAL_COUNT,
    REG_COAL_TIMER,
    REG_ERR_ADDR_LO,
    REG_ERR_ADDR_HI,
    REG_ERR_INFO,
    REG_STAT,
    REG_STAT_CLEAR,
    REG_LOGMAP
  } kfec_reg_e;

  typedef struct packed {
    kfec_reg_e               name;
    logic [QUEUE_W-1:0]      queue_id;
    logic [STAT_INDEX_W-1:0] stat;          // counter of REG_STAT
    logic [LOGMAP_SEL_W-1:0] logmap_index;  // table of REG_LOGMAP
  } kfec_reg_sel_t;

  function automatic kfec_reg_sel_t decode(input logic [AXIL_ADDR_W-1:2] word);
    logic [AXIL_ADDR_W-1:0] word_addr;
    logic [QUEUE_OFFSET_W-1:0] offset;
    kfec_reg_sel_t sel;
    word_addr = {word, 2'b00};
    offset = word_addr[QUEUE_OFFSET_W-1:0];
    sel.name = REG_NONE;
    sel.queue_id = {word_addr[9], word_addr[7]};
    sel.stat = STAT_INDEX_W'((offset - OFFSET_STAT_FIRST) >> 2);
    sel.logmap_index = word[LOGMAP_SEL_W+1:2];
    if (word_addr[AXIL_ADDR_W-1:8] == 4'h0) begin
      case (word_addr)
        ADDR_ID: sel.name = REG_ID;
        ADDR_VERSION: sel.name = REG_VERSION;
        ADDR_IRQ_STATUS: sel.name = REG_IRQ_STATUS;
        ADDR_IRQ_ENABLE: sel.name = REG_IRQ_ENABLE;
        default:
        sel.name = (word_addr >= ADDR_LOGMAP_FIRST && word_addr <= ADDR_LOGMAP_LAST) ? REG_LOGMAP
            : REG_NONE;
      endcase
    end else if (word_addr[AXIL_ADDR_W-1:10] == 2'b00 && word_addr[9] != word_addr[8]) begin
      case (offset)
        OFFSET_SQ_BASE_LO: sel.name = REG_SQ_BASE_LO;
        OFFSET_SQ_BASE_HI: sel.name = REG_SQ_BASE_HI;
        OFFSET_CQ_BASE_LO: sel.name = REG_CQ_BASE_LO;
        OFFSET_CQ_BASE_HI: sel.name = REG_CQ_BASE_HI;
        OFFSET_RING_SIZE: sel.name = REG_RING_SIZE;
        OFFSET_SQ_TAIL: sel.name = REG_SQ_TAIL;
        OFFSET_SQ_HEAD: sel.name = REG_SQ_HEAD;
        OFFSET_CQ_TAIL: sel.name = REG_CQ_TAIL;
        OFFSET_CQ_HEAD: sel.name = REG_CQ_HEAD;
        OFFSET_CTRL: sel.name = REG_CTRL;
        OFFSET_STATUS: sel.name = REG_STATUS;
        OFFSET_COAL_COUNT: sel.name = REG_COAL_COUNT;
        OFFSET_COAL_TIMER: sel.name = REG_COAL_TIMER;
        OFFSET_ERR_ADDR_LO: sel.name = REG_ERR_ADDR_LO;
        OFFSET_ERR_ADDR_HI: sel.name = REG_ERR_ADDR_HI;
        OFFSET_ERR_INFO: sel.name = REG_ERR_INFO;
        OFFSET_STAT_CLEAR: sel.name = REG_STAT_CLEAR;
        default:
        sel.name = (offset >= OFFSET_STAT_FIRST && offset <= OFFSET_STAT_LAST) ? REG_STAT : REG_NONE;
      endcase
    end
    return sel;
  endfunction

  function automatic logic ring_log2_legal(input logic [RING_LOG2_W-1:0] log2);
    return log2 >= RING_LOG2_MIN && log2 <= RING_LOG2_MAX;
  endfunction

  // Protection attributes are not checked, and the byte offset within a word is ignored.
  logic unused_inputs;
  assign unused_inputs = ^{s_axil_awprot_i, s_axil_arprot_i, s_axil_awaddr_i[1:0],
      s_axil_araddr_i[1:0]};

  // PORT OPEN
  // Ready stays low in reset and in the first cycle after it.
  logic port_enable_q;
  logic port_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_enable_q <= 1'b0;
    end else begin
      port_enable_q <= 1'b1;
    end
  end

  assign port_open = port_enable_q && !csr_port_close_i;

  // WRITE CHANNELS
  logic                   aw_full_q;
  logic [AXIL_ADDR_W-1:2] aw_addr_q;
  logic                   w_full_q;
  logic [AXIL_DATA_W-1:0] w_data_q;
  logic [AXIL_STRB_W-1:0] w_strb_q;
  logic                   b_valid_q;
  logic [            1:0] b_resp_q;
  logic                   aw_accept;
  logic                   w_accept;
  logic                   write_exec;
  logic                   write_error;

  // Half of an accepted write is still taken while the port is closed, so that it finishes.
  assign s_axil_awready_o = port_enable_q && !aw_full_q && !b_valid_q
      && (!csr_port_close_i || w_full_q);
  assign s_axil_wready_o = port_enable_q && !w_full_q && !b_valid_q
      && (!csr_port_close_i || aw_full_q);
  assign aw_accept = s_axil_awvalid_i && s_axil_awready_o;
  assign w_accept = s_axil_wvalid_i && s_axil_wready_o;
  assign write_exec = aw_full_q && w_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
    end else if (aw_accept || write_exec) begin
      aw_full_q <= aw_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_accept) aw_addr_q <= s_axil_awaddr_i[AXIL_ADDR_W-1:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_full_q <= 1'b0;
    end else if (w_accept || write_exec) begin
      w_full_q <= w_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_accept) begin
      w_data_q <= s_axil_wdata_i;
      w_strb_q <= s_axil_wstrb_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_resp_q  <= AXI_RESP_OKAY;
    end else if (write_exec) begin
      b_valid_q <= 1'b1;
      b_resp_q  <= write_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end else if (s_axil_bready_i) begin
      b_valid_q <= 1'b0;
    end
  end

  assign s_axil_bvalid_o = b_valid_q;
  assign s_axil_bresp_o  = b_resp_q;

  // READ CHANNELS
  logic                   ar_full_q;
  logic [AXIL_ADDR_W-1:2] ar_addr_q;
  logic                   r_valid_q;
  logic [AXIL_DATA_W-1:0] r_data_q;
  logic [            1:0] r_resp_q;
  logic                   ar_accept;
  logic                   read_exec;
  logic [AXIL_DATA_W-1:0] read_data;
  logic                   read_error;

  assign s_axil_arready_o = port_open && !ar_full_q && !r_valid_q;
  assign ar_accept = s_axil_arvalid_i && s_axil_arready_o;
  assign read_exec = ar_full_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_full_q <= 1'b0;
    end else if (ar_accept || read_exec) begin
      ar_full_q <= ar_accept;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_accept) ar_addr_q <= s_axil_araddr_i[AXIL_ADDR_W-1:2];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q <= 1'b0;
      r_resp_q  <= AXI_RESP_OKAY;
      r_data_q  <= '0;
    end else if (read_exec) begin
      r_valid_q <= 1'b1;
      r_resp_q  <= read_error ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_data_q  <= read_data;
    end else if (s_axil_rready_i) begin
      r_valid_q <= 1'b0;
    end
  end

  assign s_axil_rvalid_o = r_valid_q;
  assign s_axil_rdata_o = r_data_q;
  assign s_axil_rresp_o = r_resp_q;

  // POWER CONTROL
  assign csr_port_idle_o = !aw_full_q && !w_full_q && !b_valid_q && !ar_full_q && !r_valid_q;
  assign csr_access_pending_o = s_axil_awvalid_i || s_axil_wvalid_i || s_axil_arvalid_i;

  // REGISTER BANK
  logic [NUM_QUEUES-1:0][WORD-1:SQ_ALIGN] sq_base_lo_q;
  logic [NUM_QUEUES-1:0][WORD-1:0] sq_base_hi_q;
  logic [NUM_QUEUES-1:0][WORD-1:CQ_ALIGN] cq_base_lo_q;
  logic [NUM_QUEUES-1:0][WORD-1:0] cq_base_hi_q;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] sq_log2_q;
  logic [NUM_QUEUES-1:0][RING_LOG2_W-1:0] cq_log2_q;
  logic [NUM_QUEUES-1:0][COAL_COUNT_W-1:0] coal_count_q;
  logic [NUM_QUEUES-1:0][COAL_TIMER_W-1:0] coal_timer_q;
  logic [IRQ_W-1:0] irq_enable_q;
  kfec_logmap_table_t [NUM_LOGMAP_TABLES-1:0] logmap_q;

  // WRITE DECODE
  kfec_reg_sel_t write_sel;
  kfec_queue_state_e write_state;
  logic [RING_LOG2_W-1:0] write_sq_log2;
  logic [RING_LOG2_W-1:0] write_cq_log2;
  logic write_enable_bit;
  logic write_abort_bit;
  logic write_ok;
  logic irq_enable_en;
  logic [NUM_QUEUES-1:0] sq_base_lo_en;
  logic [NUM_QUEUES-1:0] sq_base_hi_en;
  logic [NUM_QUEUES-1:0] cq_base_lo_en;
  logic [NUM_QUEUES-1:0] cq_base_hi_en;
  logic [NUM_QUEUES-1:0] ring_size_en;
  logic [NUM_QUEUES-1:0] coal_count_en;
  logic [NUM_QUEUES-1:0] coal_timer_en;
  logic [NUM_LOGMAP_TABLES-1:0] logmap_en;
  logic [NUM_QUEUES-1:0][NUM_STATS-1:0] csr_stats_write;
  logic [NUM_QUEUES-1:0] csr_stats_clear;

  assign write_sel = decode(aw_addr_q[AXIL_ADDR_W-1:2]);
  assign write_state = sched_csr_state_i[write_sel.queue_id];
  assign write_sq_log2 = w_data_q[RING_SQ_LSB+:RING_LOG2_W];
  assign write_cq_log2 = w_data_q[RING_CQ_LSB+:RING_LOG2_W];
  assign write_enable_bit = w_data_q[CTRL_ENABLE];
  assign write_abort_bit = w_data_q[CTRL_ABORT];

  // An abort overrides the enable bit, so a read-modify-write of CTRL that sets ABORT works.
  always_comb begin
    write_error = 1'b0;
    if (w_strb_q != '1) begin
      write_error = 1'b1;
    end else begin
      case (write_sel.name)
        REG_IRQ_STATUS, REG_IRQ_ENABLE, REG_SQ_TAIL, REG_CQ_HEAD, REG_COAL_COUNT, REG_COAL_TIMER,
            REG_STAT, REG_STAT_CLEAR, REG_LOGMAP:
        write_error = 1'b0;
        REG_SQ_BASE_LO, REG_SQ_BASE_HI, REG_CQ_BASE_LO, REG_CQ_BASE_HI:
        write_error = write_state != QUEUE_IDLE;
        REG_RING_SIZE:
        write_error = write_state != QUEUE_IDLE || !ring_log2_legal(write_sq_log2) ||
            !ring_log2_legal(write_cq_log2);
        REG_CTRL:
        write_error = !write_abort_bit && write_enable_bit
            && (write_state == QUEUE_DRAINING || write_state == QUEUE_ERROR);
        default: write_error = 1'b1;
      endcase
    end
  end

  assign write_ok = write_exec && !write_error;

  always_comb begin
    irq_enable_en = 1'b0;
    csr_irq_clear_o = '0;
    sq_base_lo_en = '0;
    sq_base_hi_en = '0;
    cq_base_lo_en = '0;
    cq_base_hi_en = '0;
    ring_size_en = '0;
    coal_count_en = '0;
    coal_timer_en = '0;
    logmap_en = '0;
    csr_sched_sq_tail_write_o = '0;
    csr_sched_cq_head_write_o = '0;
    csr_sched_ctrl_write_o = '0;
    csr_stats_write = '0;
    csr_stats_clear = '0;
    if (write_ok) begin
      case (write_sel.name)
        REG_IRQ_STATUS: csr_irq_clear_o = w_data_q[IRQ_W-1:0];
        REG_IRQ_ENABLE: irq_enable_en = 1'b1;
        REG_SQ_BASE_LO: sq_base_lo_en[write_sel.queue_id] = 1'b1;
        REG_SQ_BASE_HI: sq_base_hi_en[write_sel.queue_id] = 1'b1;
        REG_CQ_BASE_LO: cq_base_lo_en[write_sel.queue_id] = 1'b1;
        REG_CQ_BASE_HI: cq_base_hi_en[write_sel.queue_id] = 1'b1;
        REG_RING_SIZE: ring_size_en[write_sel.queue_id] = 1'b1;
        REG_SQ_TAIL: csr_sched_sq_tail_write_o[write_sel.queue_id] = 1'b1;
        REG_CQ_HEAD: csr_sched_cq_head_write_o[write_sel.queue_id] = 1'b1;
        REG_CTRL: csr_sched_ctrl_write_o[write_sel.queue_id] = 1'b1;
        REG_COAL_COUNT: coal_count_en[write_sel.queue_id] = 1'b1;
        REG_COAL_TIMER: coal_timer_en[write_sel.queue_id] = 1'b1;
        REG_STAT: csr_stats_write[write_sel.queue_id][write_sel.stat] = 1'b1;
        REG_STAT_CLEAR: csr_stats_clear[write_sel.queue_id] = w_data_q[STAT_CLEAR_BIT];
        REG_LOGMAP: logmap_en[write_sel.logmap_index] = 1'b1;
        default: ;
      endcase
    end
  end

  assign csr_sched_ring_write_o = sq_base_lo_en | sq_base_hi_en | cq_base_lo_en | cq_base_hi_en
      | ring_size_en;
  assign csr_sched_index_o = w_data_q[SQ_INDEX_W-1:0];
  assign csr_sched_ctrl_enable_o = write_enable_bit;
  assign csr_sched_ctrl_abort_o = write_abort_bit;

  // BANK CLOCK GATE
  // The bank changes only on an applied write, so its clock runs in those cycles and has no
  // hangover.
  logic bank_write;
  logic unused_bank_clock_enable;
  logic bank_clk;

  assign bank_write = irq_enable_en || |sq_base_lo_en || |sq_base_hi_en || |cq_base_lo_en
      || |cq_base_hi_en || |ring_size_en || |coal_count_en || |coal_timer_en || |logmap_en;

  kfec_unit_clock #(
      .HOLD(0)
  ) u_bank_clock (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .wake_i  (bank_write),
      .clk_o   (bank_clk),
      .clk_en_o(unused_bank_clock_enable)
  );

  // REGISTERS
  always_ff @(posedge bank_clk or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
    end else if (irq_enable_en) begin
      irq_enable_q <= w_data_q[IRQ_W-1:0];
    end
  end

  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue
    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_base_lo_q[q] <= '0;
      end else if (sq_base_lo_en[q]) begin
        sq_base_lo_q[q] <= w_data_q[WORD-1:SQ_ALIGN];
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_base_hi_q[q] <= '0;
      end else if (sq_base_hi_en[q]) begin
        sq_base_hi_q[q] <= w_data_q;
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_base_lo_q[q] <= '0;
      end else if (cq_base_lo_en[q]) begin
        cq_base_lo_q[q] <= w_data_q[WORD-1:CQ_ALIGN];
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        cq_base_hi_q[q] <= '0;
      end else if (cq_base_hi_en[q]) begin
        cq_base_hi_q[q] <= w_data_q;
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        sq_log2_q[q] <= RING_LOG2_RESET;
        cq_log2_q[q] <= RING_LOG2_RESET;
      end else if (ring_size_en[q]) begin
        sq_log2_q[q] <= write_sq_log2;
        cq_log2_q[q] <= write_cq_log2;
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        coal_count_q[q] <= '0;
      end else if (coal_count_en[q]) begin
        coal_count_q[q] <= w_data_q[COAL_COUNT_W-1:0];
      end
    end

    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        coal_timer_q[q] <= '0;
      end else if (coal_timer_en[q]) begin
        coal_timer_q[q] <= w_data_q[COAL_TIMER_W-1:0];
      end
    end

    assign csr_sched_sq_base_o[q] = {sq_base_hi_q[q], sq_base_lo_q[q], SQ_ALIGN'(0)};
    assign csr_sched_cq_base_o[q] = {cq_base_hi_q[q], cq_base_lo_q[q], CQ_ALIGN'(0)};
  end

  // LOG-MAP TABLES
  for (genvar t = 0; t < NUM_LOGMAP_TABLES; t++) begin : g_logmap
    always_ff @(posedge bank_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        logmap_q[t] <= LOGMAP_TABLE_RESET;
      end else if (logmap_en[t]) begin
        logmap_q[t] <= kfec_logmap_table_t'(w_data_q[LOGMAP_TABLE_W-1:0]);
      end
    end
  end

  assign csr_fetch_logmap_o   = logmap_q;
  assign csr_sched_sq_log2_o  = sq_log2_q;
  assign csr_sched_cq_log2_o  = cq_log2_q;
  assign csr_irq_enable_o     = irq_enable_q;
  assign csr_irq_coal_count_o = coal_count_q;
  assign csr_irq_coal_timer_o = coal_timer_q;

  // STATISTICS
  logic [NUM_QUEUES-1:0][NUM_STATS-1:0][WORD-1:0] stats_csr_count;

  kfec_stats #(
      .NUM_STATS(NUM_STATS),
      .STAT_W   (WORD)
  ) u_stats (
      .clk_i                     (clk_i),
      .rst_ni                    (rst_ni),
      .sched_stats_retire_valid_i(sched_csr_retire_valid_i),
      .sched_stats_retire_queue_i(sched_csr_retire_queue_i),
      .sched_stats_retire_entry_i(sched_csr_retire_entry_i),
      .csr_stats_write_i         (csr_stats_write),
      .csr_stats_clear_i         (csr_stats_clear),
      .csr_stats_data_i          (w_data_q),
      .stats_csr_count_o         (stats_csr_count)
  );

  // READ MUX
  kfec_reg_sel_t read_sel;
  logic [QUEUE_W-1:0] read_queue;
  kfec_queue_state_e read_state;

  assign read_sel   = decode(ar_addr_q[AXIL_ADDR_W-1:2]);
  assign read_queue = read_sel.queue_id;
  assign read_state = sched_csr_state_i[read_queue];

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    case (read_sel.name)
      REG_ID: read_data = ID_VALUE;
      REG_VERSION: read_data = VERSION_VALUE;
      REG_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_csr_status_i;
      REG_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_q;
      REG_SQ_BASE_LO: read_data = {sq_base_lo_q[read_queue], SQ_ALIGN'(0)};
      REG_SQ_BASE_HI: read_data = sq_base_hi_q[read_queue];
      REG_CQ_BASE_LO: read_data = {cq_base_lo_q[read_queue], CQ_ALIGN'(0)};
      REG_CQ_BASE_HI: read_data = cq_base_hi_q[read_queue];
      REG_RING_SIZE: begin
        read_data[RING_SQ_LSB+:RING_LOG2_W] = sq_log2_q[read_queue];
        read_data[RING_CQ_LSB+:RING_LOG2_W] = cq_log2_q[read_queue];
      end
      REG_SQ_TAIL: read_data[SQ_INDEX_W-1:0] = sched_csr_sq_tail_i[read_queue];
      REG_SQ_HEAD: read_data[SQ_INDEX_W-1:0] = sched_csr_sq_head_i[read_queue];
      REG_CQ_TAIL: read_data[SQ_INDEX_W-1:0] = sched_csr_cq_tail_i[read_queue];
      REG_CQ_HEAD: read_data[SQ_INDEX_W-1:0] = sched_csr_cq_head_i[read_queue];
      REG_CTRL: read_data[CTRL_ENABLE] = read_state == QUEUE_ENABLED || read_state == QUEUE_ERROR;
      REG_STATUS: begin
        read_data[1:0] = read_state;
        read_data[STATUS_IN_FLIGHT_LSB+:IN_FLIGHT_W] = sched_csr_in_flight_i[read_queue];
        read_data[STATUS_DROPPED_LSB+:DROPPED_W] = sched_csr_dropped_i[read_queue];
        read_data[STATUS_PHASE] = sched_csr_phase_i[read_queue];
      end
      REG_COAL_COUNT: read_data[COAL_COUNT_W-1:0] = coal_count_q[read_queue];
      REG_COAL_TIMER: read_data[COAL_TIMER_W-1:0] = coal_timer_q[read_queue];
      REG_ERR_ADDR_LO: read_data = sched_csr_err_addr_i[read_queue][WORD-1:0];
      REG_ERR_ADDR_HI: read_data = sched_csr_err_addr_i[read_queue][ADDR_W-1:WORD];
      REG_ERR_INFO: begin
        read_data[SQ_INDEX_W-1:0] = sched_csr_err_index_i[read_queue];
        read_data[ERR_KIND_LSB+:ERR_KIND_W] = sched_csr_err_kind_i[read_queue];
        read_data[ERR_VALID] = sched_csr_err_valid_i[read_queue];
      end
      REG_STAT: read_data = stats_csr_count[read_queue][read_sel.stat];
      REG_STAT_CLEAR: read_data = '0;
      REG_LOGMAP: read_data[LOGMAP_TABLE_W-1:0] = logmap_q[read_sel.logmap_index];
      default: read_error = 1'b1;
    endcase
  end

endmodule
