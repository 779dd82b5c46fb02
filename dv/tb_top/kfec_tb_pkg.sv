package kfec_tb_pkg;
  import kfec_pkg::*;
  import kfec_ref_pkg::*;

  // REGISTER MAP
  localparam bit [11:0] REG_ID = 12'h000;
  localparam bit [11:0] REG_VERSION = 12'h004;
  localparam bit [11:0] REG_IRQ_STATUS = 12'h010;
  localparam bit [11:0] REG_IRQ_ENABLE = 12'h014;
  localparam bit [11:0] REG_LOGMAP0 = 12'h020;  // LOGMAP1 to LOGMAP3 follow at steps of 4
  localparam bit [31:0] LOGMAP_REGISTER_MASK = 32'h03ff_ffff;
  localparam bit [11:0] QUEUE_BASE = 12'h100;
  localparam bit [11:0] QUEUE_STRIDE = 12'h080;
  localparam bit [11:0] Q_SQ_BASE_LO = 12'h00;
  localparam bit [11:0] Q_SQ_BASE_HI = 12'h04;
  localparam bit [11:0] Q_CQ_BASE_LO = 12'h08;
  localparam bit [11:0] Q_CQ_BASE_HI = 12'h0c;
  localparam bit [11:0] Q_RING_SIZE = 12'h10;
  localparam bit [11:0] Q_SQ_TAIL = 12'h14;
  localparam bit [11:0] Q_SQ_HEAD = 12'h18;
  localparam bit [11:0] Q_CQ_TAIL = 12'h1c;
  localparam bit [11:0] Q_CQ_HEAD = 12'h20;
  localparam bit [11:0] Q_CTRL = 12'h24;
  localparam bit [11:0] Q_STATUS = 12'h28;
  localparam bit [11:0] Q_COAL_COUNT = 12'h2c;
  localparam bit [11:0] Q_COAL_TIMER = 12'h30;
  localparam bit [11:0] Q_ERR_ADDR_LO = 12'h34;
  localparam bit [11:0] Q_ERR_ADDR_HI = 12'h38;
  localparam bit [11:0] Q_ERR_INFO = 12'h3c;

  localparam bit [31:0] ID_VALUE = 32'h4b46_4543;
  localparam bit [31:0] VERSION_VALUE = 32'h0001_0002;

  localparam int unsigned ERR_KIND_FETCH = 1;
  localparam int unsigned ERR_KIND_READ = 2;
  localparam int unsigned ERR_KIND_WRITE = 3;
  localparam int unsigned ERR_KIND_CQE = 4;

  localparam int unsigned GUARD_BYTES = 64;

  function automatic bit [11:0] queue_reg(int unsigned queue, bit [11:0] offset);
    return QUEUE_BASE + QUEUE_STRIDE * 12'(queue) + offset;
  endfunction

  function automatic string status_name(int unsigned status);
    case (status)
      0: return "OK";
      1: return "CRC_FAIL";
      2: return "DESC_ERROR";
      3: return "BUS_ERROR";
      4: return "ABORTED";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  `include "kfec_tb_util.svh"
  `include "kfec_tb_axi_mem.svh"
  `include "kfec_tb_axil_drv.svh"
  `include "kfec_tb_env.svh"
  `include "kfec_tb_tests.svh"
  `include "kfec_tb_dec_tests.svh"
  `include "kfec_tb_cover_tests.svh"
  `include "kfec_tb_figures.svh"
  `include "kfec_tb_power_tests.svh"
  `include "kfec_tb_gate_tests.svh"
  `include "kfec_tb_stats_tests.svh"
  `include "kfec_tb_audit_tests.svh"
  `include "kfec_tb_sweep_tests.svh"
  `include "kfec_tb_loader_tests.svh"
  `include "kfec_tb_hd_tests.svh"
  `include "kfec_tb_logmap_tests.svh"
  `include "kfec_tb_audit_logmap_tests.svh"
  `include "kfec_tb_ldpc_front_tests.svh"
  `include "kfec_tb_ldpc_tests.svh"
  `include "kfec_tb_ldpc_figures.svh"
  `include "kfec_tb_completion_tests.svh"
  `include "kfec_tb_abort_count_tests.svh"
endpackage
