// Bit-true transaction-level reference model of the Kupang-FEC block.
package kfec_ref_pkg;

  // Decoding mode of a turbo block, the correction table unpacked
  typedef struct {
    bit enable;
    int unsigned entry[8];
    int unsigned shift;
  } kfec_ref_logmap_t;

  `include "kfec_ref_util.svh"
  `include "kfec_ref_crc.svh"
  `include "kfec_ref_qpp.svh"
  `include "kfec_ref_turbo_enc.svh"
  `include "kfec_ref_turbo_dec.svh"
  `include "kfec_ref_seg.svh"
  `include "kfec_ref_cc_enc.svh"
  `include "kfec_ref_rate_match.svh"
  `include "kfec_ref_viterbi.svh"
  `include "kfec_ref_channel.svh"
  `include "kfec_ref_ldpc_code.svh"
  `include "kfec_ref_ldpc_enc.svh"
  `include "kfec_ref_ldpc_dec.svh"
  `include "kfec_ref_ldpc_rate.svh"
  `include "kfec_ref_job.svh"
  `include "kfec_ref_ldpc_job.svh"
  `include "kfec_ref_stats.svh"

endpackage
