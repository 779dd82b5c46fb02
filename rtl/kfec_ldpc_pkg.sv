// Private sizes and records of the LDPC decoder.
package kfec_ldpc_pkg;
  import kfec_pkg::*;

  // SIZES
  localparam int unsigned LDPC_POS_W = LDPC_WEIGHT_W;  // edge position in its layer, 0 to 19
  localparam int unsigned LDPC_ABS_W = LDPC_APP_W - 1;  // magnitude of a Q value, 0 to 127
  localparam int unsigned LDPC_MSG_W = LDPC_MAG_W + 1;  // signed check message
  localparam int unsigned LDPC_DIFF_W = LDPC_APP_W + 1;
  localparam int unsigned LDPC_FIFO_DEPTH = LDPC_WEIGHT_MAX + 4;
  localparam int unsigned LDPC_CHAN_PER_CYCLE = 8;  // channel values copied per cycle
  localparam int unsigned LDPC_CHAN_OFFSET_W = 4;  // offset inside a column, up to 11
  localparam logic [LDPC_ABS_W-1:0] LDPC_ABS_MAX = '1;

  // EDGE OF A LAYER, FROM ISSUE TO WRITE-BACK
  typedef struct packed {
    logic [LDPC_NB_W-1:0]   column;
    logic [LDPC_Z_W-1:0]    shift;   // rotation of the column word once written back
    logic [LDPC_CIRC_W-1:0] circ;    // circulant index in the table
    logic [LDPC_POS_W-1:0]  pos;
    logic [LDPC_MB_W-1:0]   layer;
    logic                   first;
    logic                   last;
  } kfec_ldpc_edge_t;

  // Stored message of one check row: scaled minimum, scaled second minimum and the
  // position of the minimum.
  typedef struct packed {
    logic [LDPC_POS_W-1:0] index;
    logic [LDPC_MAG_W-1:0] min2;
    logic [LDPC_MAG_W-1:0] min1;
  } kfec_ldpc_msg_t;

  localparam int unsigned LDPC_MSG_WORD_W = $bits(kfec_ldpc_msg_t);

  // Running state of one check row while its layer is read
  typedef struct packed {
    logic                  sign;    // product of the Q signs
    logic                  parity;  // XOR of the APP signs read
    logic [LDPC_POS_W-1:0] index;
    logic [LDPC_ABS_W-1:0] min2;
    logic [LDPC_ABS_W-1:0] min1;
  } kfec_ldpc_acc_t;

  // Final message of one check row during its write-back
  typedef struct packed {
    logic           sign;
    kfec_ldpc_msg_t msg;
  } kfec_ldpc_final_t;

  // Layer FIFO value of one lane
  typedef struct packed {
    logic                  app_sign;  // sign of the APP value read
    logic [LDPC_APP_W-1:0] q;
  } kfec_ldpc_q_t;

  localparam int unsigned LDPC_Q_W = $bits(kfec_ldpc_q_t);

endpackage
