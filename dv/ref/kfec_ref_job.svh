typedef int kfec_ref_lambda_t[];
typedef kfec_ref_lambda_t kfec_ref_ldpc_lambdas_t[$];

// DESCRIPTOR CHECKS, IN THE ORDER THEY ARE APPLIED
typedef enum int {
  CHECK_PASS,
  CHECK_OPCODE,
  CHECK_TB_SIZE,
  CHECK_TB_CRC_LEN,
  CHECK_COLS,
  CHECK_E0,
  CHECK_E1,
  CHECK_C,
  CHECK_C_MINUS,
  CHECK_FILLER,
  CHECK_RV,
  CHECK_K_PLUS,
  CHECK_QPP_PLUS,
  CHECK_K_MINUS,
  CHECK_QPP_MINUS,
  CHECK_SIZES,
  CHECK_MULTI_BLOCK,
  CHECK_FIRST_BLOCK,
  CHECK_MAX_ITER,
  CHECK_ET_MODE,
  CHECK_ET_CRC,
  CHECK_CC_C,
  CHECK_CC_C_MINUS,
  CHECK_CC_FILLER,
  CHECK_CC_K,
  CHECK_CC_K_RANGE,
  CHECK_CC_COMBINE,
  CHECK_LDPC_TABLE_ADDR,
  CHECK_LDPC_TABLE,
  CHECK_LDPC_C,
  CHECK_LDPC_C_MINUS,
  CHECK_LDPC_FILLER,
  CHECK_LDPC_RV,
  CHECK_LDPC_SIZES,
  CHECK_LDPC_MULTI_BLOCK,
  CHECK_LDPC_FIRST_BLOCK,
  CHECK_LDPC_MAX_ITER,
  CHECK_LDPC_ET_MODE,
  CHECK_LDPC_ET_CRC
} kfec_ref_check_e;

// Checks of the descriptor alone, which random_invalid makes. The LDPC checks after them
// need a code table in memory.
localparam int unsigned KFEC_REF_NUM_CHECKS = 27;

localparam int unsigned KFEC_REF_OP_TURBO_DEC = 0;
localparam int unsigned KFEC_REF_OP_TURBO_ENC = 1;
localparam int unsigned KFEC_REF_OP_CC_DEC = 2;
localparam int unsigned KFEC_REF_OP_CC_ENC = 3;
localparam int unsigned KFEC_REF_OP_LDPC_DEC = 4;

localparam int unsigned KFEC_REF_STATUS_OK = 0;
localparam int unsigned KFEC_REF_STATUS_CRC_FAIL = 1;
localparam int unsigned KFEC_REF_STATUS_DESC_ERROR = 2;
localparam int unsigned KFEC_REF_STATUS_BUS_ERROR = 3;
localparam int unsigned KFEC_REF_STATUS_ABORTED = 4;

localparam int unsigned KFEC_REF_E_MAX = 24576;

function automatic string kfec_ref_check_text(kfec_ref_check_e check);
  case (check)
    CHECK_PASS:        return "descriptor valid";
    CHECK_OPCODE:      return "opcode must be 0 to 4";
    CHECK_TB_SIZE:     return "A must be at least 1";
    CHECK_TB_CRC_LEN:  return "L_tb must be at most 24";
    CHECK_COLS:        return "cols must be 1 to 32";
    CHECK_E0:          return "e0 is used (e_switch > 0) and must be 1 to E_MAX";
    CHECK_E1:          return "e1 is used (e_switch < C) and must be 1 to E_MAX";
    CHECK_C:           return "turbo: C must be 1 to 16";
    CHECK_C_MINUS:     return "turbo: C- must not exceed C";
    CHECK_FILLER:      return "turbo: F must be at most 63";
    CHECK_RV:          return "turbo: rv must be at most 3";
    CHECK_K_PLUS:      return "turbo: K+ (C+ > 0) must be a multiple of 8 from 40 to 6144";
    CHECK_QPP_PLUS:    return "turbo: f1+ must be odd, f2+ even, both below K+";
    CHECK_K_MINUS:     return "turbo: K- (C- > 0) must be a multiple of 8 from 40 to 6144";
    CHECK_QPP_MINUS:   return "turbo: f1- must be odd, f2- even, both below K-";
    CHECK_SIZES:       return "turbo: A + L_tb + C L_cb + F must equal C+ K+ + C- K-";
    CHECK_MULTI_BLOCK: return "turbo: C > 1 only when A + L_tb > 6144";
    CHECK_FIRST_BLOCK: return "turbo: K_first must exceed F + L_cb";
    CHECK_MAX_ITER:    return "turbo decode: max_iter must be 1 to 8";
    CHECK_ET_MODE:     return "turbo decode: early-termination mode must be 0 to 2";
    CHECK_ET_CRC:      return "turbo decode: CRC early termination needs C > 1 or L_tb = 24";
    CHECK_CC_C:        return "convolutional: C must be 1";
    CHECK_CC_C_MINUS:  return "convolutional: C- must be 0";
    CHECK_CC_FILLER:   return "convolutional: F must be 0";
    CHECK_CC_K:        return "convolutional: K+ must equal A + L_tb";
    CHECK_CC_K_RANGE:  return "convolutional: K+ must be 16 to 512";
    CHECK_CC_COMBINE:  return "convolutional decode: combine is not allowed";
    CHECK_LDPC_TABLE_ADDR: return "LDPC: the code-table address must be a multiple of 8";
    CHECK_LDPC_TABLE:  return "LDPC: the code table fails its checks";
    CHECK_LDPC_C:      return "LDPC: C must be 1 to 16";
    CHECK_LDPC_C_MINUS: return "LDPC: C- must be 0";
    CHECK_LDPC_FILLER: return "LDPC: F must be at most 63";
    CHECK_LDPC_RV:     return "LDPC: rv must be at most 3";
    CHECK_LDPC_SIZES:  return "LDPC: A + L_tb + C L_cb + F must equal C kb Z";
    CHECK_LDPC_MULTI_BLOCK: return "LDPC: C > 1 only when A + L_tb > kb Z";
    CHECK_LDPC_FIRST_BLOCK: return "LDPC: kb Z must exceed F + L_cb";
    CHECK_LDPC_MAX_ITER: return "LDPC: max_iter must be 1 to 8";
    CHECK_LDPC_ET_MODE: return "LDPC: early-termination mode must be 0 to 2";
    CHECK_LDPC_ET_CRC: return "LDPC: CRC early termination needs C > 1 or L_tb = 24";
    default:           return "unknown check";
  endcase
endfunction

// DESCRIPTOR
class kfec_ref_desc;

  int unsigned            opcode;
  int unsigned            flags;
  int unsigned            max_iter;
  int unsigned            reserved_3;
  int unsigned            sw_tag;
  int unsigned            tb_size;  // A
  bit              [23:0] tb_crc_poly;
  int unsigned            tb_crc_len;  // L_tb
  int unsigned            c;
  int unsigned            c_minus;
  int unsigned            filler;  // F
  int unsigned            reserved_19;
  int unsigned            k_plus;
  int unsigned            k_minus;
  int unsigned            f1_plus;
  int unsigned            f2_plus;
  int unsigned            f1_minus;
  int unsigned            f2_minus;
  int unsigned            e0;
  int unsigned            e1;
  int unsigned            e_switch;
  int unsigned            rv;
  int unsigned            cols;
  int unsigned            reserved_39;
  longint unsigned        input_addr;
  longint unsigned        output_addr;
  longint unsigned        harq_addr;
  kfec_ref_ldpc_code      ldpc_code;  // the table at ldpc_table_addr(), for validation

  // LAYOUT
  static function longint unsigned field(kfec_ref_bytes_t bytes, int unsigned first,
                                         int unsigned num_bytes);
    longint unsigned value = 0;
    for (int unsigned i = 0; i < num_bytes; i++) value[8*i+:8] = bytes[first+i];
    return value;
  endfunction

  static function void put(ref kfec_ref_bytes_t bytes, input int unsigned first,
                           input int unsigned num_bytes, input int unsigned value);
    for (int unsigned i = 0; i < num_bytes; i++) bytes[first+i] = value[8*i+:8];
  endfunction

  static function void put_addr(ref kfec_ref_bytes_t bytes, input int unsigned first,
                                input longint unsigned value);
    for (int unsigned i = 0; i < 8; i++) bytes[first+i] = value[8*i+:8];
  endfunction

  function void from_bytes(kfec_ref_bytes_t bytes);
    opcode      = 32'(field(bytes, 0, 1));
    flags       = 32'(field(bytes, 1, 1));
    max_iter    = 32'(field(bytes, 2, 1));
    reserved_3  = 32'(field(bytes, 3, 1));
    sw_tag      = 32'(field(bytes, 4, 4));
    tb_size     = 32'(field(bytes, 8, 4));
    tb_crc_poly = 24'(field(bytes, 12, 3));
    tb_crc_len  = 32'(field(bytes, 15, 1));
    c           = 32'(field(bytes, 16, 1));
    c_minus     = 32'(field(bytes, 17, 1));
    filler      = 32'(field(bytes, 18, 1));
    reserved_19 = 32'(field(bytes, 19, 1));
    k_plus      = 32'(field(bytes, 20, 2));
    k_minus     = 32'(field(bytes, 22, 2));
    f1_plus     = 32'(field(bytes, 24, 2));
    f2_plus     = 32'(field(bytes, 26, 2));
    f1_minus    = 32'(field(bytes, 28, 2));
    f2_minus    = 32'(field(bytes, 30, 2));
    e0          = 32'(field(bytes, 32, 2));
    e1          = 32'(field(bytes, 34, 2));
    e_switch    = 32'(field(bytes, 36, 1));
    rv          = 32'(field(bytes, 37, 1));
    cols        = 32'(field(bytes, 38, 1));
    reserved_39 = 32'(field(bytes, 39, 1));
    input_addr  = field(bytes, 40, 8);
    output_addr = field(bytes, 48, 8);
    harq_addr   = field(bytes, 56, 8);
  endfunction

  // Fields wider than their bytes are cut to the byte width.
  function kfec_ref_bytes_t to_bytes();
    kfec_ref_bytes_t bytes;
    for (int i = 0; i < 64; i++) bytes.push_back(8'h00);
    put(bytes, 0, 1, opcode);
    put(bytes, 1, 1, flags);
    put(bytes, 2, 1, max_iter);
    put(bytes, 3, 1, reserved_3);
    put(bytes, 4, 4, sw_tag);
    put(bytes, 8, 4, tb_size);
    put(bytes, 12, 3, 32'(tb_crc_poly));
    put(bytes, 15, 1, tb_crc_len);
    put(bytes, 16, 1, c);
    put(bytes, 17, 1, c_minus);
    put(bytes, 18, 1, filler);
    put(bytes, 19, 1, reserved_19);
    put(bytes, 20, 2, k_plus);
    put(bytes, 22, 2, k_minus);
    put(bytes, 24, 2, f1_plus);
    put(bytes, 26, 2, f2_plus);
    put(bytes, 28, 2, f1_minus);
    put(bytes, 30, 2, f2_minus);
    put(bytes, 32, 2, e0);
    put(bytes, 34, 2, e1);
    put(bytes, 36, 1, e_switch);
    put(bytes, 37, 1, rv);
    put(bytes, 38, 1, cols);
    put(bytes, 39, 1, reserved_39);
    put_addr(bytes, 40, input_addr);
    put_addr(bytes, 48, output_addr);
    put_addr(bytes, 56, harq_addr);
    return bytes;
  endfunction

  // Byte i in bits 8i+7:8i, the layout of the packed descriptor type of the design.
  function bit [511:0] to_vector();
    kfec_ref_bytes_t bytes = to_bytes();
    bit [511:0] vector;
    foreach (bytes[i]) vector[8*i+:8] = bytes[i];
    return vector;
  endfunction

  function void from_vector(bit [511:0] vector);
    kfec_ref_bytes_t bytes;
    for (int i = 0; i < 64; i++) bytes.push_back(vector[8*i+:8]);
    from_bytes(bytes);
  endfunction

  function kfec_ref_desc copy();
    kfec_ref_desc other = new();
    other.from_bytes(to_bytes());
    other.ldpc_code = ldpc_code;
    return other;
  endfunction

  // LDPC TABLE ADDRESS
  // Bytes 24 to 31, in place of the four QPP fields
  function longint unsigned ldpc_table_addr();
    return {f2_minus[15:0], f1_minus[15:0], f2_plus[15:0], f1_plus[15:0]};
  endfunction

  function void set_ldpc_table_addr(longint unsigned addr);
    f1_plus  = 32'(addr[15:0]);
    f2_plus  = 32'(addr[31:16]);
    f1_minus = 32'(addr[47:32]);
    f2_minus = 32'(addr[63:48]);
  endfunction

  function bit ldpc();
    return opcode == KFEC_REF_OP_LDPC_DEC;
  endfunction

  // DERIVED FIELDS
  function bit turbo();
    return opcode == KFEC_REF_OP_TURBO_DEC || opcode == KFEC_REF_OP_TURBO_ENC;
  endfunction

  function bit combine();
    return flags[0];
  endfunction

  function int unsigned et_mode();
    return (flags >> 1) & 3;
  endfunction

  // Log-MAP and its table register, read by turbo decode only
  function bit logmap();
    return opcode == KFEC_REF_OP_TURBO_DEC && flags[3];
  endfunction

  function int unsigned table_select();
    return (flags >> 4) & 3;
  endfunction

  function int unsigned e_of(int unsigned r);
    return (r < e_switch) ? e0 : e1;
  endfunction

  function int unsigned f1_of(int unsigned r);
    return (r < c_minus) ? f1_minus : f1_plus;
  endfunction

  function int unsigned f2_of(int unsigned r);
    return (r < c_minus) ? f2_minus : f2_plus;
  endfunction

  // Byte offset of block r in the LLR input of a decode job
  function longint unsigned input_offset(int unsigned r);
    longint unsigned offset = 0;
    for (int unsigned i = 0; i < r; i++) offset += longint'(e_of(i));
    return offset;
  endfunction

  // Byte offset of block r in the HARQ buffer
  function longint unsigned harq_offset(int unsigned r);
    longint unsigned offset = 0;
    if (ldpc()) return kfec_ref_ldpc_rate::harq_offset(ldpc_code.n(), r);
    for (int unsigned i = 0; i < r; i++) offset += longint'(kfec_ref_util::pad8(3 * k_of(i) + 12));
    return offset;
  endfunction

  function int unsigned k_of(int unsigned r);
    if (ldpc()) return ldpc_code.k();
    return (r < c_minus) ? k_minus : k_plus;
  endfunction

  // An LDPC job takes K+ = kb Z from its table and has no K- block.
  function kfec_ref_seg seg();
    kfec_ref_seg s;
    if (ldpc()) s = new(tb_size, tb_crc_len, tb_crc_poly, c, 0, ldpc_code.k(), 0, filler);
    else s = new(tb_size, tb_crc_len, tb_crc_poly, c, c_minus, k_plus, k_minus, filler);
    return s;
  endfunction

  function string to_string();
    if (ldpc())
      return $sformatf(
          {
            "op=%0d flags=%02h iter=%0d tag=%08h A=%0d L_tb=%0d poly=%06h C=%0d C-=%0d F=%0d ",
            "table=%0h e0=%0d e1=%0d e_switch=%0d rv=%0d cols=%0d in=%0h out=%0h harq=%0h"
          },
          opcode, flags, max_iter, sw_tag, tb_size, tb_crc_len, tb_crc_poly, c, c_minus, filler,
          ldpc_table_addr(), e0, e1, e_switch, rv, cols, input_addr, output_addr, harq_addr);
    return $sformatf(
        {
          "op=%0d flags=%02h iter=%0d tag=%08h A=%0d L_tb=%0d poly=%06h C=%0d C-=%0d ",
          "F=%0d K+=%0d K-=%0d f+=%0d/%0d f-=%0d/%0d e0=%0d e1=%0d e_switch=%0d ",
          "rv=%0d cols=%0d in=%0h out=%0h harq=%0h"
        },
        opcode,
        flags,
        max_iter,
        sw_tag,
        tb_size,
        tb_crc_len,
        tb_crc_poly,
        c,
        c_minus,
        filler,
        k_plus,
        k_minus,
        f1_plus,
        f2_plus,
        f1_minus,
        f2_minus,
        e0,
        e1,
        e_switch,
        rv,
        cols,
        input_addr,
        output_addr,
        harq_addr
    );
  endfunction

  // VALIDATION
  static function bit k_ok(int unsigned k);
    return (k % 8 == 0) && k >= 40 && k <= 6144;
  endfunction

  static function bit qpp_ok(int unsigned k, int unsigned f1, int unsigned f2);
    return (f1 % 2 == 1) && (f2 % 2 == 0) && f1 < k && f2 < k;
  endfunction

  static function bit e_ok(int unsigned e);
    return e >= 1 && e <= KFEC_REF_E_MAX;
  endfunction

  // First failing check, or CHECK_PASS
  function kfec_ref_check_e validate();
    longint a = longint'(tb_size);
    longint b = a + longint'(tb_crc_len);
    longint c_plus = longint'(c) - longint'(c_minus);
    longint l_cb = (c > 1) ? 24 : 0;
    longint k_first = (c_minus > 0) ? longint'(k_minus) : longint'(k_plus);

    if (opcode > 4) return CHECK_OPCODE;
    if (tb_size < 1) return CHECK_TB_SIZE;
    if (tb_crc_len > 24) return CHECK_TB_CRC_LEN;
    if (cols < 1 || cols > 32) return CHECK_COLS;
    if (e_switch > 0 && !e_ok(e0)) return CHECK_E0;
    if (e_switch < c && !e_ok(e1)) return CHECK_E1;

    if (ldpc()) return validate_ldpc();
    if (turbo()) begin
      if (c < 1 || c > 16) return CHECK_C;
      if (c_minus > c) return CHECK_C_MINUS;
      if (filler > 63) return CHECK_FILLER;
      if (rv > 3) return CHECK_RV;
      if (c_plus > 0 && !k_ok(k_plus)) return CHECK_K_PLUS;
      if (c_plus > 0 && !qpp_ok(k_plus, f1_plus, f2_plus)) return CHECK_QPP_PLUS;
      if (c_minus > 0 && !k_ok(k_minus)) return CHECK_K_MINUS;
      if (c_minus > 0 && !qpp_ok(k_minus, f1_minus, f2_minus)) return CHECK_QPP_MINUS;
      if (b + longint'(c) * l_cb + longint'(filler)
          != c_plus * longint'(k_plus) + longint'(c_minus) * longint'(k_minus))
        return CHECK_SIZES;
      if (c > 1 && b <= 6144) return CHECK_MULTI_BLOCK;
      if (k_first <= longint'(filler) + l_cb) return CHECK_FIRST_BLOCK;
      if (opcode == KFEC_REF_OP_TURBO_DEC) begin
        if (max_iter < 1 || max_iter > 8) return CHECK_MAX_ITER;
        if (et_mode() > 2) return CHECK_ET_MODE;
        if (et_mode() == 1 && !(c > 1 || tb_crc_len == 24)) return CHECK_ET_CRC;
      end
    end else begin
      if (c != 1) return CHECK_CC_C;
      if (c_minus != 0) return CHECK_CC_C_MINUS;
      if (filler != 0) return CHECK_CC_FILLER;
      if (longint'(k_plus) != b) return CHECK_CC_K;
      if (k_plus < 16 || k_plus > 512) return CHECK_CC_K_RANGE;
      if (opcode == KFEC_REF_OP_CC_DEC && combine()) return CHECK_CC_COMBINE;
    end
    return CHECK_PASS;
  endfunction

  // The LDPC checks after those of every opcode, with the table as ldpc_code holds it
  function kfec_ref_check_e validate_ldpc();
    longint b = longint'(tb_size) + longint'(tb_crc_len);
    longint l_cb = (c > 1) ? 24 : 0;
    longint k;
    if (ldpc_table_addr() % 8 != 0) return CHECK_LDPC_TABLE_ADDR;
    if (ldpc_code == null || ldpc_code.check() != "") return CHECK_LDPC_TABLE;
    k = longint'(ldpc_code.k());
    if (c < 1 || c > 16) return CHECK_LDPC_C;
    if (c_minus != 0) return CHECK_LDPC_C_MINUS;
    if (filler > 63) return CHECK_LDPC_FILLER;
    if (rv > 3) return CHECK_LDPC_RV;
    if (b + longint'(c) * l_cb + longint'(filler) != longint'(c) * k) return CHECK_LDPC_SIZES;
    if (c > 1 && b <= k) return CHECK_LDPC_MULTI_BLOCK;
    if (k <= longint'(filler) + l_cb) return CHECK_LDPC_FIRST_BLOCK;
    if (max_iter < 1 || max_iter > 8) return CHECK_LDPC_MAX_ITER;
    if (et_mode() > 2) return CHECK_LDPC_ET_MODE;
    if (et_mode() == 1 && !(c > 1 || tb_crc_len == 24)) return CHECK_LDPC_ET_CRC;
    return CHECK_PASS;
  endfunction

endclass

// EXPECTED COMPLETION ENTRY, WITHOUT SQ INDEX AND PHASE
class kfec_ref_cqe;

  int unsigned sw_tag;
  int unsigned status;
  bit          tb_crc_checked;
  bit          tb_crc_pass;
  int unsigned half_iters;
  int unsigned cb_crc_fail;
  int unsigned cb_count;

  function kfec_ref_bytes_t to_bytes(int unsigned sq_index, bit phase);
    kfec_ref_bytes_t bytes;
    for (int i = 0; i < 16; i++) bytes.push_back(8'h00);
    kfec_ref_desc::put(bytes, 0, 4, sw_tag);
    kfec_ref_desc::put(bytes, 4, 2, sq_index);
    kfec_ref_desc::put(bytes, 6, 1, status);
    bytes[7] = {5'b0, tb_crc_pass, tb_crc_checked, phase};
    kfec_ref_desc::put(bytes, 8, 2, half_iters);
    kfec_ref_desc::put(bytes, 10, 1, cb_crc_fail);
    kfec_ref_desc::put(bytes, 11, 1, cb_count);
    return bytes;
  endfunction

  // Compares an entry read from memory, ignoring sq_index and phase.
  function bit compare(kfec_ref_bytes_t actual, output string diff);
    kfec_ref_bytes_t expected = to_bytes(32'(kfec_ref_desc::field(actual, 4, 2)), actual[7][0]);
    diff = "";
    foreach (expected[i]) begin
      if (expected[i] != actual[i])
        diff = {diff, $sformatf(" byte %0d: expected %02h, got %02h;", i, expected[i], actual[i])};
    end
    return diff == "";
  endfunction

  function string to_string();
    return $sformatf(
        "tag=%08h status=%0d tb_crc=%0d/%0d half_iters=%0d cb_crc_fail=%0d cb_count=%0d",
        sw_tag,
        status,
        tb_crc_checked,
        tb_crc_pass,
        half_iters,
        cb_crc_fail,
        cb_count
    );
  endfunction

endclass

// WHOLE-JOB MODEL
class kfec_ref_job;

  kfec_ref_desc desc;
  kfec_ref_check_e check;
  string message;
  bit modelled;  // 1 once the job's outcome is known
  kfec_ref_cqe cqe;
  longint unsigned out_addr;
  kfec_ref_bytes_t out_bytes;  // expected bytes from out_addr
  kfec_ref_bits_t coded;  // coded bits of the job, block after block
  kfec_ref_ints_t block_e;  // E of each block

  // Decode results
  longint unsigned harq_out_addr;
  kfec_ref_bytes_t harq_out_bytes;  // HARQ regions of every block from harq_out_addr
  kfec_ref_bits_t decoded;  // b as decoded, A + L_tb bits
  kfec_ref_ints_t block_half_iters;
  kfec_ref_bits_t block_et_crc_pass;  // the early-termination CRC passed on the output copy
  kfec_ref_bits_t block_decisions[$];  // d[0..K-1] of each block
  kfec_ref_soft_cb block_soft[$];  // recovered soft buffer of each block
  int unsigned bound_errors;  // metric bound violations of the decoders
  string bound_messages[$];
  kfec_ref_logmap_t block_logmap;  // mode of the turbo blocks of a decode job
  kfec_ref_ldpc_lambdas_t block_lambda;  // recovered soft buffer of each LDPC block

  // Table registers LOGMAP0 to LOGMAP3 as the descriptor read sees them
  bit [31:0] logmap_tables[4];

  kfec_ref_turbo_dec turbo_dec;
  kfec_ref_viterbi viterbi;
  kfec_ref_ldpc_dec ldpc_dec;

  function new();
    foreach (logmap_tables[i]) logmap_tables[i] = kfec_ref_turbo_dec::LOGMAP_TABLE_RESET;
    desc = new();
    cqe = new();
    turbo_dec = new();
    turbo_dec.keep_trace = 1'b0;
    viterbi = new();
    ldpc_dec = new();
    ldpc_dec.keep_trace = 1'b0;
  endfunction

  function void run(kfec_ref_bytes_t desc_bytes, kfec_ref_mem mem);
    desc = new();
    desc.from_bytes(desc_bytes);
    cqe = new();
    cqe.sw_tag = desc.sw_tag;
    out_addr = desc.output_addr;
    out_bytes.delete();
    coded.delete();
    block_e.delete();
    harq_out_addr = desc.harq_addr;
    harq_out_bytes.delete();
    decoded.delete();
    block_half_iters.delete();
    block_et_crc_pass.delete();
    block_decisions.delete();
    block_soft.delete();
    block_lambda.delete();
    bound_errors = 0;
    bound_messages.delete();
    modelled = 0;
    block_logmap =
        kfec_ref_turbo_dec::logmap_mode(desc.logmap(), logmap_tables[desc.table_select()]);

    if (desc.ldpc()) desc.ldpc_code = read_ldpc_table(desc.ldpc_table_addr(), mem);
    check = desc.validate();
    if (check != CHECK_PASS) begin
      message = $sformatf("DESC_ERROR: %s", kfec_ref_check_text(check));
      cqe.status = KFEC_REF_STATUS_DESC_ERROR;
      modelled = 1;
      return;
    end

    case (desc.opcode)
      KFEC_REF_OP_TURBO_ENC: encode(1, mem);
      KFEC_REF_OP_CC_ENC:    encode(0, mem);
      KFEC_REF_OP_TURBO_DEC: decode(1, mem);
      KFEC_REF_OP_LDPC_DEC:  decode_ldpc(mem);
      default:               decode(0, mem);
    endcase
  endfunction

  // Bits 31:26 of a table register read zero.
  function void set_logmap_table(int unsigned index, bit [31:0] value);
    logmap_tables[index] = value & 32'h03ff_ffff;
  endfunction

  function void run_desc(kfec_ref_desc d, kfec_ref_mem mem);
    run(d.to_bytes(), mem);
  endfunction

  // ENCODE
  function void encode(bit turbo, kfec_ref_mem mem);
    kfec_ref_seg seg = desc.seg();
    kfec_ref_bits_t payload = mem.read_bits(desc.input_addr, desc.tb_size);
    kfec_ref_bits_t b = seg.attach_tb_crc(payload);

    for (int unsigned r = 0; r < desc.c; r++) begin
      kfec_ref_bits_t block = seg.block_bits(b, r);
      kfec_ref_bits_t d0;
      kfec_ref_bits_t d1;
      kfec_ref_bits_t d2;
      kfec_ref_rate_match rm;
      int unsigned k = seg.k_of(r);
      if (turbo) begin
        kfec_ref_turbo_enc::encode(block, k, desc.f1_of(r), desc.f2_of(r), d0, d1, d2);
        rm = new(1, k + 4, seg.filler_of(r));
      end else begin
        kfec_ref_cc_enc::encode(block, d0, d1, d2);
        rm = new(0, k, 0);
      end
      block_e.push_back(int'(desc.e_of(r)));
      coded = {coded, rm.encode(d0, d1, d2, desc.e_of(r), turbo ? desc.rv : 0, desc.cols)};
    end

    out_bytes = kfec_ref_util::bits_to_bytes(coded);
    cqe.status = KFEC_REF_STATUS_OK;
    cqe.cb_count = desc.c;
    modelled = 1;
    message = $sformatf("encode: %0d blocks, %0d coded bits", desc.c, coded.size());
  endfunction

  // DECODE
  function void decode(bit turbo, kfec_ref_mem mem);
    kfec_ref_seg seg = desc.seg();
    int unsigned half_iters = 0;
    string kind;
    string tb_crc;

    for (int unsigned r = 0; r < desc.c; r++) begin
      int unsigned k = seg.k_of(r);
      int unsigned filler = seg.filler_of(r);
      int unsigned e_len = desc.e_of(r);
      int unsigned rv = turbo ? desc.rv : 0;
      bit combine = turbo && desc.combine();
      kfec_ref_bytes_t channel = mem.read_bytes(desc.input_addr + desc.input_offset(r), e_len);
      kfec_ref_bytes_t harq_in;
      kfec_ref_soft_cb buffer;
      kfec_ref_bits_t d;

      // Rate recovery and HARQ
      if (combine) begin
        harq_in = mem.read_bytes(desc.harq_addr + desc.harq_offset(r),
                                 kfec_ref_soft_cb::harq_bytes_of(k));
      end
      buffer = kfec_ref_rate_recovery::recover(turbo, k, filler, channel, rv, desc.cols, combine,
                                               harq_in);
      block_e.push_back(int'(e_len));
      block_soft.push_back(buffer);
      if (turbo) harq_out_bytes = {harq_out_bytes, buffer.harq_bytes()};

      if (turbo) begin
        d = decode_turbo(r, buffer);
        half_iters += turbo_dec.half_iters;
      end else begin
        d = decode_viterbi(buffer);
      end
      block_decisions.push_back(d);
      seg.add_block(r, d);
    end

    // Output and completion
    decoded = seg.b_out;
    out_bytes = kfec_ref_util::bits_to_bytes(seg.payload());
    cqe.status = seg.crc_fail() ? KFEC_REF_STATUS_CRC_FAIL : KFEC_REF_STATUS_OK;
    cqe.tb_crc_checked = seg.tb_crc_checked();
    cqe.tb_crc_pass = seg.tb_crc_pass();
    cqe.cb_crc_fail = seg.cb_crc_fail;
    cqe.cb_count = desc.c;
    cqe.half_iters = half_iters;
    modelled = 1;
    kind = "convolutional";
    if (turbo) kind = "turbo";
    tb_crc = "not checked";
    if (seg.tb_crc_checked()) tb_crc = seg.tb_crc_pass() ? "passed" : "failed";
    message = $sformatf(
        "%s decode: %0d blocks, %0d half-iterations, %0d CB CRC failures, TB CRC %s",
        kind,
        desc.c,
        half_iters,
        seg.cb_crc_fail,
        tb_crc
    );
  endfunction

  // LDPC DECODE
  // The header and exactly the entries it counts, as the descriptor fetch reads them; none
  // for an address that is not a multiple of 8, since such a table is never read.
  static function kfec_ref_ldpc_code read_ldpc_table(longint unsigned addr, kfec_ref_mem mem);
    kfec_ref_bytes_t bytes;
    if (addr % 8 != 0) return null;
    bytes = mem.read_bytes(addr, kfec_ref_ldpc_code::HDR_BYTES);
    bytes = mem.read_bytes(addr, kfec_ref_ldpc_code::HDR_BYTES + 2 * bytes[3]);
    return kfec_ref_ldpc_code::from_bytes(bytes);
  endfunction

  function void decode_ldpc(kfec_ref_mem mem);
    kfec_ref_ldpc_code code = desc.ldpc_code;
    kfec_ref_seg seg = desc.seg();
    int unsigned n = code.n();
    int unsigned iterations = 0;
    int crc_sel = kfec_ref_ldpc_dec::CRC_SEL_NONE;
    string tb_crc;
    if (desc.c > 1) crc_sel = kfec_ref_ldpc_dec::CRC_SEL_CB;
    else if (desc.tb_crc_len == 24) crc_sel = kfec_ref_ldpc_dec::CRC_SEL_TB;
    block_lambda.delete();

    for (int unsigned r = 0; r < desc.c; r++) begin
      int unsigned filler = seg.filler_of(r);
      int unsigned e_len = desc.e_of(r);
      kfec_ref_bytes_t channel = mem.read_bytes(desc.input_addr + desc.input_offset(r), e_len);
      kfec_ref_bytes_t harq_in;
      kfec_ref_bits_t d;
      int lambda[];

      // Rate recovery and HARQ
      if (desc.combine()) harq_in = mem.read_bytes(desc.harq_addr + desc.harq_offset(r), n);
      kfec_ref_ldpc_rate::recover(n, filler, channel, code.k0[desc.rv], desc.cols,
                                  desc.combine(), harq_in, lambda);
      block_e.push_back(int'(e_len));
      block_lambda.push_back(lambda);
      harq_out_bytes = {harq_out_bytes, kfec_ref_ldpc_rate::harq_bytes(lambda)};

      // Layered decoding
      ldpc_dec.set_block(code, filler, crc_sel, desc.tb_crc_poly, int'(desc.et_mode()),
                         int'(desc.max_iter));
      ldpc_dec.lambda = lambda;
      ldpc_dec.run();
      iterations += ldpc_dec.iterations;
      block_half_iters.push_back(ldpc_dec.iterations);
      block_et_crc_pass.push_back(ldpc_dec.et_crc_pass);
      foreach (ldpc_dec.decisions[i]) d.push_back(ldpc_dec.decisions[i]);
      block_decisions.push_back(d);
      seg.add_block(r, d);
    end

    // Output and completion, the iterations in the half-iteration field
    decoded = seg.b_out;
    out_bytes = kfec_ref_util::bits_to_bytes(seg.payload());
    cqe.status = seg.crc_fail() ? KFEC_REF_STATUS_CRC_FAIL : KFEC_REF_STATUS_OK;
    cqe.tb_crc_checked = seg.tb_crc_checked();
    cqe.tb_crc_pass = seg.tb_crc_pass();
    cqe.cb_crc_fail = seg.cb_crc_fail;
    cqe.cb_count = desc.c;
    cqe.half_iters = iterations;
    modelled = 1;
    tb_crc = "not checked";
    if (seg.tb_crc_checked()) tb_crc = seg.tb_crc_pass() ? "passed" : "failed";
    message = $sformatf("LDPC decode: %0d blocks of %s, %0d iterations, %0d CB CRC failures, TB CRC %s",
                        desc.c, code.describe(), iterations, seg.cb_crc_fail, tb_crc);
  endfunction

  // Early termination by CRC uses CRC24B when C > 1 and the 24-bit TB CRC when C = 1.
  function kfec_ref_bits_t decode_turbo(int unsigned r, kfec_ref_soft_cb buffer);
    kfec_ref_bits_t d;
    int crc_sel = kfec_ref_turbo_dec::CRC_SEL_NONE;
    if (desc.c > 1) crc_sel = kfec_ref_turbo_dec::CRC_SEL_CB;
    else if (desc.tb_crc_len == 24) crc_sel = kfec_ref_turbo_dec::CRC_SEL_TB;
    turbo_dec.set_block(buffer.k, desc.f1_of(r), desc.f2_of(r), (r == 0) ? desc.filler : 0, crc_sel,
                        desc.tb_crc_poly, int'(desc.et_mode()), int'(desc.max_iter));
    turbo_dec.set_logmap(block_logmap);
    turbo_dec.ls   = buffer.ls;
    turbo_dec.lp1  = buffer.lp1;
    turbo_dec.lp2  = buffer.lp2;
    turbo_dec.tail = buffer.tail;
    turbo_dec.run();
    block_half_iters.push_back(turbo_dec.half_iters);
    block_et_crc_pass.push_back(turbo_dec.et_crc_pass);
    bound_errors += turbo_dec.bound_errors;
    foreach (turbo_dec.bound_messages[i]) begin
      bound_messages.push_back($sformatf("block %0d: %s", r, turbo_dec.bound_messages[i]));
    end
    foreach (turbo_dec.decisions[i]) d.push_back(turbo_dec.decisions[i]);
    return d;
  endfunction

  function kfec_ref_bits_t decode_viterbi(kfec_ref_soft_cb buffer);
    kfec_ref_bits_t d;
    viterbi.set_block(buffer.k);
    viterbi.ls  = buffer.ls;
    viterbi.lp1 = buffer.lp1;
    viterbi.lp2 = buffer.lp2;
    viterbi.run();
    block_half_iters.push_back(0);
    block_et_crc_pass.push_back(1'b0);
    bound_errors += viterbi.bound_errors;
    foreach (viterbi.bound_messages[i]) bound_messages.push_back(viterbi.bound_messages[i]);
    foreach (viterbi.decisions[i]) d.push_back(viterbi.decisions[i]);
    return d;
  endfunction

  // Writes the expected output, and for a turbo or LDPC decode the HARQ regions, into a memory
  // image.
  function void apply(kfec_ref_mem mem);
    mem.write_bytes(out_addr, out_bytes);
    mem.write_bytes(harq_out_addr, harq_out_bytes);
  endfunction

endclass

// DESCRIPTOR BUILDER AND RANDOMISER
class kfec_ref_desc_builder;

  // QPP TABLE
  // Path from +qpp_table=..., else dv/tests/fixtures/qpp_table.txt from the working directory.
  static function bit load_table(string path = "");
    if (kfec_ref_qpp::table_k.size() > 0) return 1;
    if (path == "" && !$value$plusargs("qpp_table=%s", path)) begin
      path = "dv/tests/fixtures/qpp_table.txt";
    end
    if (!kfec_ref_qpp::load_table(path)) begin
      $display("kfec_ref_desc_builder: cannot read QPP table %s", path);
      return 0;
    end
    return 1;
  endfunction

  static function void lookup(int unsigned k, output int unsigned f1, output int unsigned f2);
    void'(kfec_ref_qpp::lookup(k, f1, f2));
  endfunction

  // SEGMENTATION AS SOFTWARE COMPUTES IT
  static function void segment(longint unsigned b, output int unsigned c,
                               output int unsigned c_minus, output int unsigned k_plus,
                               output int unsigned k_minus, output int unsigned f);
    longint blocks;
    longint b_prime;
    longint total;
    int unsigned index = 0;
    if (b <= 6144) begin
      blocks  = 1;
      b_prime = longint'(b);
    end else begin
      blocks  = (longint'(b) + 6119) / 6120;
      b_prime = longint'(b) + 24 * blocks;
    end
    while (index + 1 < kfec_ref_qpp::table_k.size()
           && blocks * longint'(kfec_ref_qpp::table_k[index]) < b_prime)
    index++;
    c = 32'(blocks);
    k_plus = kfec_ref_qpp::table_k[index];
    k_minus = 0;
    c_minus = 0;
    if (blocks > 1 && index > 0) begin
      k_minus = kfec_ref_qpp::table_k[index-1];
      c_minus = 32'((blocks * longint'(k_plus) - b_prime) / (longint'(k_plus) - longint'(k_minus)));
    end
    total = (blocks - longint'(c_minus)) * longint'(k_plus);
    total += longint'(c_minus) * longint'(k_minus);
    f = 32'(total - b_prime);
  endfunction

  static function kfec_ref_desc build(
      int unsigned opcode, int unsigned a, int unsigned l_tb, bit [23:0] poly, int unsigned e0,
      int unsigned e1, int unsigned e_switch, int unsigned rv, int unsigned cols,
      int unsigned flags, int unsigned max_iter, longint unsigned input_addr,
      longint unsigned output_addr, longint unsigned harq_addr, int unsigned sw_tag = 0);
    kfec_ref_desc d = new();
    void'(load_table());
    d.opcode = opcode;
    d.flags = flags;
    d.max_iter = max_iter;
    d.sw_tag = sw_tag;
    d.tb_size = a;
    d.tb_crc_len = l_tb;
    d.tb_crc_poly = poly;
    d.e0 = e0;
    d.e1 = e1;
    d.e_switch = e_switch;
    d.rv = rv;
    d.cols = cols;
    d.input_addr = input_addr;
    d.output_addr = output_addr;
    d.harq_addr = harq_addr;
    if (opcode == KFEC_REF_OP_TURBO_DEC || opcode == KFEC_REF_OP_TURBO_ENC) begin
      segment(longint'(a) + longint'(l_tb), d.c, d.c_minus, d.k_plus, d.k_minus, d.filler);
      lookup(d.k_plus, d.f1_plus, d.f2_plus);
      if (d.c_minus > 0) lookup(d.k_minus, d.f1_minus, d.f2_minus);
    end else begin
      d.c = 1;
      d.c_minus = 0;
      d.filler = 0;
      d.k_plus = a + l_tb;
      d.k_minus = 0;
    end
    return d;
  endfunction

  // RANDOM FIELDS
  static function int unsigned range(int unsigned lo, int unsigned hi);
    return lo + $urandom() % (hi - lo + 1);
  endfunction

  static function bit coin();
    return $urandom() % 2 == 1;
  endfunction

  static function int unsigned table_k_between(int unsigned lo, int unsigned hi);
    int unsigned choices[$];
    foreach (kfec_ref_qpp::table_k[i]) begin
      if (kfec_ref_qpp::table_k[i] >= lo && kfec_ref_qpp::table_k[i] <= hi)
        choices.push_back(kfec_ref_qpp::table_k[i]);
    end
    return choices[$urandom()%choices.size()];
  endfunction

  // Poly bits at and above L are left zero.
  static function void random_crc(output int unsigned l_tb, output bit [23:0] poly);
    case ($urandom() % 6)
      0: begin
        l_tb = 0;
        poly = 24'h0;
      end
      1: begin
        l_tb = 24;
        poly = KFEC_REF_CRC24A;
      end
      2: begin
        l_tb = 24;
        poly = KFEC_REF_CRC24B;
      end
      3: begin
        l_tb = 16;
        poly = KFEC_REF_CRC16;
      end
      4: begin
        l_tb = 8;
        poly = 24'h00009b;
      end
      default: begin
        l_tb = range(1, 24);
        poly = 24'($urandom()) & (24'hffffff >> (24 - l_tb));
      end
    endcase
  endfunction

  // An E for a block of K, from far below K to beyond the circular buffer.
  static function int unsigned random_e(int unsigned k);
    int unsigned e;
    case ($urandom() % 6)
      0: e = range(1, k / 2 + 1);
      1: e = range(k / 2, k + 4);
      2: e = k + 4 + $urandom() % 32;
      3: e = range(k + 4, 3 * k + 12);
      4: e = range(3 * k, 4 * k + 100);
      default: e = range(1, 3 * k + 12);
    endcase
    return (e > KFEC_REF_E_MAX) ? KFEC_REF_E_MAX : e;
  endfunction

  // Any byte address in the 4 GB region of the given number
  static function longint unsigned random_addr(int unsigned region);
    return {region, 32'h0} + 64'($urandom() % 4096);
  endfunction

  // A valid descriptor of the opcode; max_bits bounds A + L_tb.
  static function kfec_ref_desc random_valid(int unsigned opcode, int unsigned max_bits = 6144);
    kfec_ref_desc d;
    int unsigned l_tb;
    bit [23:0] poly;
    int unsigned a;
    int unsigned flags;
    int unsigned k;
    longint unsigned input_addr;
    longint unsigned output_addr;
    longint unsigned harq_addr;
    int unsigned rv;
    int unsigned cols;
    int unsigned max_iter;
    bit turbo = opcode < 2;
    void'(load_table());
    random_crc(l_tb, poly);

    if (turbo) begin
      case ($urandom() % 4)
        0: a = range(1, 200);
        1: a = range(1, (max_bits > 6144 ? 6144 : max_bits) - l_tb);
        2: a = range(1, 1024);
        default:
        a = (max_bits > 6144) ? range(6145 - l_tb, max_bits - l_tb) : range(1, max_bits - l_tb);
      endcase
    end else begin
      if (l_tb == 0 && $urandom() % 2 == 0) a = range(16, 512);
      else a = range((l_tb >= 16) ? 1 : 16 - l_tb, 512 - l_tb);
    end

    flags = $urandom() % 8;
    if (opcode == KFEC_REF_OP_TURBO_DEC) begin
      if (flags[2:1] == 3) flags[2:1] = 0;
    end
    if (opcode == KFEC_REF_OP_CC_DEC) flags[0] = 0;

    input_addr = random_addr(1);
    output_addr = random_addr(2);
    harq_addr = random_addr(3) & ~64'h7;
    rv = $urandom() % 4;
    cols = range(1, 32);
    max_iter = range(1, 8);
    d = build(
        opcode,
        a,
        l_tb,
        poly,
        0,
        0,
        0,
        rv,
        cols,
        flags,
        max_iter,
        input_addr,
        output_addr,
        harq_addr,
        $urandom()
    );
    if (opcode == KFEC_REF_OP_TURBO_DEC && d.et_mode() == 1 && !(d.c > 1 || d.tb_crc_len == 24))
      d.flags = d.flags & ~32'h6;

    k = d.k_plus;
    d.e0 = random_e(k);
    d.e1 = random_e(k);
    d.e_switch = ($urandom() % 8 == 0) ? range(0, 255) : range(0, d.c);

    // Unused fields carry garbage, which the block must ignore.
    d.reserved_3 = $urandom() % 256;
    d.reserved_19 = $urandom() % 256;
    d.reserved_39 = $urandom() % 256;
    if (d.c_minus == 0) begin
      d.k_minus  = $urandom() % 65536;
      d.f1_minus = $urandom() % 65536;
      d.f2_minus = $urandom() % 65536;
    end
    if (d.e_switch == 0) d.e0 = $urandom() % 65536;
    if (d.e_switch >= d.c) d.e1 = $urandom() % 65536;
    if (opcode != KFEC_REF_OP_TURBO_DEC) d.max_iter = $urandom() % 256;
    if (!turbo) begin
      d.rv = $urandom() % 256;
      d.k_minus = $urandom() % 65536;
      d.f1_plus = $urandom() % 65536;
      d.f2_plus = $urandom() % 65536;
    end
    if (opcode != KFEC_REF_OP_TURBO_DEC) d.harq_addr = {$urandom(), $urandom()};

    // A single block may also be described as one K- block.
    if (turbo && d.c == 1 && $urandom() % 8 == 0) begin
      d.c_minus  = 1;
      d.k_minus  = d.k_plus;
      d.f1_minus = d.f1_plus;
      d.f2_minus = d.f2_plus;
      d.k_plus   = $urandom() % 65536;
      d.f1_plus  = $urandom() % 65536;
      d.f2_plus  = $urandom() % 65536;
    end
    return d;
  endfunction

  // A descriptor whose first failing check is the one given.
  static function kfec_ref_desc random_invalid(kfec_ref_check_e check);
    kfec_ref_desc d;
    int unsigned  k;
    int unsigned  opcode;
    void'(load_table());

    case (check)
      CHECK_OPCODE, CHECK_TB_SIZE, CHECK_TB_CRC_LEN, CHECK_COLS, CHECK_E0, CHECK_E1:
      opcode = $urandom() % 4;
      CHECK_MAX_ITER, CHECK_ET_MODE, CHECK_ET_CRC: opcode = KFEC_REF_OP_TURBO_DEC;
      CHECK_CC_C, CHECK_CC_C_MINUS, CHECK_CC_FILLER, CHECK_CC_K, CHECK_CC_K_RANGE:
      opcode = range(2, 3);
      CHECK_CC_COMBINE: opcode = KFEC_REF_OP_CC_DEC;
      default: opcode = $urandom() % 2;
    endcase
    d = random_valid(opcode);

    case (check)
      CHECK_OPCODE: d.opcode = range(5, 255);

      CHECK_TB_SIZE: begin
        d.tb_size = 0;
        if (d.turbo()) begin
          // One block made of CRC and filler only
          d.tb_crc_len = range(1, 24);
          d.c = 1;
          d.c_minus = 0;
          d.k_plus = 8 * range(5, (d.tb_crc_len + 63) / 8);
          lookup(d.k_plus, d.f1_plus, d.f2_plus);
          d.filler = d.k_plus - d.tb_crc_len;
          if (d.opcode == KFEC_REF_OP_TURBO_DEC) d.flags = d.flags & ~32'h6;
        end else begin
          d.tb_crc_len = range(16, 24);
          d.k_plus = d.tb_crc_len;
        end
        d.tb_crc_poly = 24'($urandom()) & (24'hffffff >> (24 - d.tb_crc_len));
      end

      CHECK_TB_CRC_LEN: begin
        int unsigned l_tb = range(25, 255);
        int unsigned a = d.turbo() ? range(1, 6000) : range(1, 512 - l_tb);
        d = resized(d, a, l_tb, 24'($urandom()));
        d.flags = d.flags & ~32'h6;
      end

      CHECK_COLS: d.cols = ($urandom() % 4 == 0) ? 0 : range(33, 255);

      CHECK_E0: begin
        d.e_switch = range(1, 255);
        d.e0 = ($urandom() % 4 == 0) ? 0 : range(KFEC_REF_E_MAX + 1, 65535);
      end

      CHECK_E1: begin
        d.e_switch = range(0, d.c - 1);
        if (d.e_switch > 0) d.e0 = random_e(d.k_plus);
        d.e1 = ($urandom() % 4 == 0) ? 0 : range(KFEC_REF_E_MAX + 1, 65535);
      end

      CHECK_C: begin
        if (coin()) begin
          d.c = coin() ? 0 : range(17, 255);
        end else begin
          // Seventeen blocks, which software would segment this way
          d = resized(d, range(16 * 6120 + 1, 17 * 6120) - 24, 24, KFEC_REF_CRC24A);
        end
      end

      CHECK_C_MINUS: d.c_minus = range(d.c + 1, 255);

      CHECK_FILLER: begin
        d.c = 1;
        d.c_minus = 0;
        d.filler = range(64, 255);
        k = table_k_between(d.filler + d.tb_crc_len + 1, 6144);
        d.k_plus = k;
        lookup(k, d.f1_plus, d.f2_plus);
        d.tb_size = k - d.tb_crc_len - d.filler;
      end

      CHECK_RV: d.rv = range(4, 255);

      CHECK_K_PLUS: begin
        if (d.c_minus == d.c) d.c_minus = d.c - 1;
        d.k_plus  = bad_k();
        d.f1_plus = 3;
        d.f2_plus = 10;
      end

      CHECK_QPP_PLUS: begin
        if (d.c_minus == d.c) begin
          d.c_minus = 0;
          d.k_plus  = d.k_minus;
          d.f1_plus = d.f1_minus;
          d.f2_plus = d.f2_minus;
        end
        bad_qpp(d.k_plus, d.f1_plus, d.f2_plus);
      end

      CHECK_K_MINUS: begin
        if (d.c_minus == 0) to_minus(d);
        d.k_minus  = bad_k();
        d.f1_minus = 3;
        d.f2_minus = 10;
      end

      CHECK_QPP_MINUS: begin
        if (d.c_minus == 0) to_minus(d);
        bad_qpp(d.k_minus, d.f1_minus, d.f2_minus);
      end

      CHECK_SIZES: begin
        if (d.filler < 63 && coin()) d.filler++;
        else d.tb_size = d.tb_size + range(1, 7);
      end

      CHECK_MULTI_BLOCK: begin
        if (coin()) begin
          // Totals add up, but the TB would fit one block.
          d.c = 2;
          d.c_minus = 0;
          d.k_plus = 40;
          lookup(40, d.f1_plus, d.f2_plus);
          d.tb_size = 8;
          d.tb_crc_len = 0;
          d.filler = 24;
        end else begin
          d.c = range(2, 4);
          d.c_minus = 0;
          d.k_plus = table_k_between(160, 6144 / d.c);
          lookup(d.k_plus, d.f1_plus, d.f2_plus);
          d.filler  = range(0, 63);
          d.tb_size = d.c * (d.k_plus - 24) - d.filler - d.tb_crc_len;
        end
        if (d.opcode == KFEC_REF_OP_TURBO_DEC) d.flags = d.flags & ~32'h6;
      end

      CHECK_FIRST_BLOCK: begin
        d.c = range(3, 16);
        d.c_minus = range(1, d.c - 2);
        d.filler = range(16, 63);
        d.k_minus = 8 * range(5, (d.filler + 24) / 8);
        lookup(d.k_minus, d.f1_minus, d.f2_minus);
        d.k_plus = table_k_between(3200, 6144);
        lookup(d.k_plus, d.f1_plus, d.f2_plus);
        d.tb_crc_len = 24;
        d.tb_crc_poly = KFEC_REF_CRC24A;
        d.tb_size = (d.c - d.c_minus) * d.k_plus + d.c_minus * d.k_minus - d.c * 24 - d.filler - 24;
      end

      CHECK_MAX_ITER: d.max_iter = ($urandom() % 4 == 0) ? 0 : range(9, 255);

      CHECK_ET_MODE: d.flags = d.flags | 32'h6;

      CHECK_ET_CRC: begin
        // One block with a short or no TB CRC
        int unsigned l_tb = coin() ? (coin() ? 0 : 8) : range(0, 23);
        int unsigned a = range(1, 6144 - l_tb);
        d = resized(d, a, l_tb, 24'h00009b & (24'hffffff >> (24 - l_tb)));
        d.flags = (d.flags & ~32'h6) | 32'h2;
      end

      CHECK_CC_C: d.c = coin() ? 0 : range(2, 255);

      CHECK_CC_C_MINUS: d.c_minus = range(1, 255);

      CHECK_CC_FILLER: d.filler = range(1, 255);

      CHECK_CC_K: d.k_plus = (d.k_plus + range(1, 65535)) % 65536;

      CHECK_CC_K_RANGE: begin
        if (coin()) begin
          d.tb_crc_len = range(0, 8);
          d.tb_size = range(1, 15 - d.tb_crc_len);
        end else begin
          d.tb_size = range(513, 60000);
        end
        d.tb_crc_poly = 24'($urandom()) & (24'hffffff >> (24 - d.tb_crc_len));
        if (d.tb_crc_len == 0) d.tb_crc_poly = 0;
        d.k_plus = d.tb_size + d.tb_crc_len;
      end

      CHECK_CC_COMBINE: d.flags = d.flags | 32'h1;

      default: ;
    endcase

    // Every used E valid again, so that no earlier check fails instead
    if (check > CHECK_E1) fit_e(d);
    return d;
  endfunction

  // The segmentation of another TB size, other fields kept
  static function kfec_ref_desc resized(kfec_ref_desc d, int unsigned a, int unsigned l_tb,
                                        bit [23:0] poly);
    kfec_ref_desc other = build(
        d.opcode,
        a,
        l_tb,
        poly,
        d.e0,
        d.e1,
        d.e_switch,
        d.rv,
        d.cols,
        d.flags,
        d.max_iter,
        d.input_addr,
        d.output_addr,
        d.harq_addr,
        d.sw_tag
    );
    return other;
  endfunction

  // A K that is not a multiple of 8 from 40 to 6144
  static function int unsigned bad_k();
    case ($urandom() % 4)
      0: return 8 * range(0, 4);
      1: return 8 * range(769, 8191);
      default: return 8 * range(5, 768) + range(1, 7);
    endcase
  endfunction

  static function void bad_qpp(int unsigned k, inout int unsigned f1, inout int unsigned f2);
    case ($urandom() % 4)
      0: f1 = 2 * range(0, k / 2 - 1);
      1: f2 = 2 * range(0, k / 2 - 1) + 1;
      2: f1 = k + 1 + 2 * range(0, 100);
      default: f2 = k + 2 * range(0, 100);
    endcase
  endfunction

  // Describes every block of a valid descriptor as a K- block.
  static function void to_minus(kfec_ref_desc d);
    d.c_minus  = d.c;
    d.k_minus  = d.k_plus;
    d.f1_minus = d.f1_plus;
    d.f2_minus = d.f2_plus;
  endfunction

  // Makes every used E valid after the block sizes changed.
  static function void fit_e(kfec_ref_desc d);
    d.e0 = random_e(d.k_plus >= 40 && d.k_plus <= 6144 ? d.k_plus : 512);
    d.e1 = random_e(d.k_plus >= 40 && d.k_plus <= 6144 ? d.k_plus : 512);
  endfunction

endclass
