// Classes of the DMA and descriptor fetch testbench.
package tb_dma_pkg;

  typedef kfec_pkg::kfec_logmap_table_t [kfec_pkg::NUM_LOGMAP_TABLES-1:0] logmap_tables_t;
  typedef byte unsigned byte_queue_t[$];

  // One client request and what was seen of it.
  class tb_dma_req;
    int unsigned client;
    bit [1:0] tag;
    longint unsigned addr;
    int unsigned len;
    byte unsigned bytes[$];  // write data, or the bytes read
    bit kill_seen;  // the tag was killed while the request was open
    bit err;  // reported on the last beat or the completion
    longint unsigned accept_cycle;
    longint unsigned first_beat_cycle;
    longint unsigned last_beat_cycle;
    bit first_beat_seen;
  endclass

  // One dispatched descriptor.
  class tb_dma_disp;
    bit                   [1:0] tag;
    bit                   [1:0] queue_id;
    bit                   [7:0] sq_index;
    longint unsigned            desc_addr;
    kfec_pkg::kfec_desc_t       desc;
    string                      name;
    bit                         expect_ok;  // outcome the directed case is built for
    bit                         directed;
    bit                         bus_error;  // the descriptor sits in an error range
    bit                         kill_seen;
    logmap_tables_t             logmap_tables;  // at the descriptor's first beat
    byte unsigned               code_table[$];  // LDPC code table as placed in memory
  endclass

  `include "tb_dma_mem.svh"
  `include "tb_dma_desc.svh"

endpackage
