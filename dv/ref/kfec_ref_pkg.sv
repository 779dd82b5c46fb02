// Bit-true transaction-level reference model of the Kupang-FEC block.
package kfec_ref_pkg;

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
  `include "kfec_ref_job.svh"
  `include "kfec_ref_stats.svh"

endpackage
