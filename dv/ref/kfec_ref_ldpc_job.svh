// LDPC DECODE JOBS AS SOFTWARE BUILDS THEM
class kfec_ref_ldpc_job;

  // Encoders by table text, since each forms the inverse of its parity part once
  static kfec_ref_ldpc_enc encoders[string];

  static function kfec_ref_ldpc_enc encoder_of(kfec_ref_ldpc_code code);
    string key = code.to_text();
    if (!encoders.exists(key)) encoders[key] = new(code);
    return encoders[key];
  endfunction

  // SEGMENTATION
  // One block when B = A + L_tb fits kb Z, else the fewest blocks of kb Z - 24 TB bits each.
  // F takes up the rest, so the caller picks sizes that leave it below 64.
  static function void segment(kfec_ref_ldpc_code code, int unsigned b, output int unsigned c,
                               output int unsigned filler);
    int unsigned k = code.k();
    if (b <= k) begin
      c = 1;
      filler = k - b;
    end else begin
      c = (b + k - 24 - 1) / (k - 24);
      filler = c * (k - 24) - b;
    end
  endfunction

  static function kfec_ref_desc build(kfec_ref_ldpc_code code, int unsigned a, int unsigned l_tb,
                                      bit [23:0] poly, int unsigned e0, int unsigned e1,
                                      int unsigned e_switch, int unsigned rv, int unsigned cols,
                                      int unsigned flags, int unsigned max_iter,
                                      int unsigned sw_tag = 0);
    kfec_ref_desc d = new();
    d.opcode = KFEC_REF_OP_LDPC_DEC;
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
    d.ldpc_code = code;
    segment(code, a + l_tb, d.c, d.filler);
    d.c_minus = 0;
    // Not read for this opcode
    d.k_plus = $urandom() % 65536;
    d.k_minus = $urandom() % 65536;
    return d;
  endfunction

  // ENCODE
  // Channel bits of every block, block after block: TB CRC, segmentation with filler and CB
  // CRC, the systematic encoder, then the circular-buffer walk from k0 of the job's rv with
  // the channel interleaver.
  static function kfec_ref_bits_t coded_bits(kfec_ref_desc d, kfec_ref_bits_t payload);
    kfec_ref_seg seg = d.seg();
    kfec_ref_ldpc_code code = d.ldpc_code;
    kfec_ref_ldpc_enc enc = encoder_of(code);
    kfec_ref_bits_t b = seg.attach_tb_crc(payload);
    kfec_ref_bits_t coded;
    for (int unsigned r = 0; r < d.c; r++) begin
      kfec_ref_bits_t block = seg.block_bits(b, r);
      bit info[];
      bit word[];
      info = new[block.size()];
      foreach (block[i]) info[i] = block[i];
      enc.encode(info, word);
      coded = {
        coded, kfec_ref_ldpc_rate::encode(word, code.k0[d.rv], seg.filler_of(r), d.e_of(r), d.cols)
      };
    end
    return coded;
  endfunction

endclass
