interface kfec_sys_if (
    input logic clk_i
);
  logic rst_ni;
  logic irq;
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic clk_stop;  // holds the testbench clock low
  longint unsigned cycle;  // clock edges since time zero
endinterface
