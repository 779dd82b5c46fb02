// PER-QUEUE STATISTICS
localparam int unsigned KFEC_REF_STAT_JOBS = 0;
localparam int unsigned KFEC_REF_STAT_CBS = 1;
localparam int unsigned KFEC_REF_STAT_CRC_FAIL = 2;
localparam int unsigned KFEC_REF_STAT_ERRORS = 3;
localparam int unsigned KFEC_REF_STAT_HALF_ITERS = 4;
localparam int unsigned KFEC_REF_NUM_STATS = 5;

// The five counters of one queue, each saturating at all ones.
class kfec_ref_stats;

  bit [31:0] counter[KFEC_REF_NUM_STATS];

  static function string name_of(int unsigned index);
    case (index)
      KFEC_REF_STAT_JOBS:     return "STAT_JOBS";
      KFEC_REF_STAT_CBS:      return "STAT_CBS";
      KFEC_REF_STAT_CRC_FAIL: return "STAT_CRC_FAIL";
      KFEC_REF_STAT_ERRORS:   return "STAT_ERRORS";
      default:                return "STAT_HALF_ITERS";
    endcase
  endfunction

  static function bit [31:0] add(bit [31:0] value, longint unsigned step);
    longint unsigned sum = longint'(value) + step;
    return (sum > 64'hffff_ffff) ? 32'hffff_ffff : 32'(sum);
  endfunction

  // What one completion entry adds to each counter.
  static function void steps(int unsigned status, int unsigned cb_count, int unsigned half_iters,
                             output longint unsigned step[KFEC_REF_NUM_STATS]);
    step[KFEC_REF_STAT_JOBS] = 1;
    step[KFEC_REF_STAT_CBS] = cb_count;
    step[KFEC_REF_STAT_CRC_FAIL] = (status == KFEC_REF_STATUS_CRC_FAIL);
    step[KFEC_REF_STAT_ERRORS] = (status == KFEC_REF_STATUS_DESC_ERROR)
                                 || (status == KFEC_REF_STATUS_BUS_ERROR);
    step[KFEC_REF_STAT_HALF_ITERS] = half_iters;
  endfunction

  function void update(int unsigned status, int unsigned cb_count, int unsigned half_iters);
    longint unsigned step[KFEC_REF_NUM_STATS];
    steps(status, cb_count, half_iters, step);
    foreach (counter[i]) counter[i] = add(counter[i], step[i]);
  endfunction

  function void update_entry(kfec_ref_cqe cqe);
    update(cqe.status, cqe.cb_count, cqe.half_iters);
  endfunction

  // A write meeting an update in one cycle loads the written value plus the update.
  function void load(int unsigned index, bit [31:0] value);
    counter[index] = value;
  endfunction

  function void clear();
    foreach (counter[i]) counter[i] = 0;
  endfunction

  function kfec_ref_stats copy();
    kfec_ref_stats other = new();
    other.counter = counter;
    return other;
  endfunction

  function string to_string();
    return $sformatf("jobs %0d cbs %0d crc_fail %0d errors %0d half_iters %0d",
                     counter[KFEC_REF_STAT_JOBS], counter[KFEC_REF_STAT_CBS],
                     counter[KFEC_REF_STAT_CRC_FAIL], counter[KFEC_REF_STAT_ERRORS],
                     counter[KFEC_REF_STAT_HALF_ITERS]);
  endfunction

endclass
