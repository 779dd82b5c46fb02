// LDPC RATE MATCHING AND RECOVERY
// The circular buffer is the codeword, Ncb = N, with no interleaver and no dummy bits.
class kfec_ref_ldpc_rate;

  localparam int LLR_MIN = -32;
  localparam int LLR_MAX = 31;
  localparam int FILLER_LLR = 31;
  localparam int unsigned LLR_BANKS = 8;

  // Codeword positions of out[0 .. E-1]: (k0 + i) mod N, filler positions 0 .. F-1 skipped
  static function kfec_ref_ints_t select(int unsigned n, int unsigned k0, int unsigned filler,
                                         int unsigned e_len);
    kfec_ref_ints_t positions;
    int unsigned i = 0;
    while (positions.size() < e_len) begin
      int unsigned p = (k0 + i) % n;
      i++;
      if (p < filler) continue;
      positions.push_back(int'(p));
    end
    return positions;
  endfunction

  // Channel bits f[0 .. E-1] of one codeword
  static function kfec_ref_bits_t encode(const ref bit word[], input int unsigned k0,
                                         input int unsigned filler, input int unsigned e_len,
                                         input int unsigned cols);
    kfec_ref_bits_t f;
    kfec_ref_ints_t positions = select(word.size(), k0, filler, e_len);
    for (int unsigned e = 0; e < e_len; e++) f.push_back(1'b0);
    foreach (positions[e]) begin
      f[kfec_ref_rate_match::channel_pos(e, e_len, cols)] = word[positions[e]];
    end
    return f;
  endfunction

  // Soft buffer of one code block: HARQ value or zero, filler at +31, then every channel
  // LLR added with saturation at its position.
  static function void recover(int unsigned n, int unsigned filler, kfec_ref_bytes_t channel,
                               int unsigned k0, int unsigned cols, bit combine,
                               kfec_ref_bytes_t harq_in, output int lambda[]);
    kfec_ref_ints_t positions = select(n, k0, filler, channel.size());
    lambda = new[n];
    foreach (lambda[p]) lambda[p] = combine ? kfec_ref_util::llr_from_byte(harq_in[p]) : 0;
    for (int unsigned p = 0; p < filler; p++) lambda[p] = FILLER_LLR;
    foreach (positions[e]) begin
      int llr = kfec_ref_util::llr_from_byte(
          channel[kfec_ref_rate_match::channel_pos(e, channel.size(), cols)]
      );
      lambda[positions[e]] = kfec_ref_util::sat(lambda[positions[e]] + llr, LLR_MIN, LLR_MAX);
    end
  endfunction

  // HARQ REGION
  // N LLRs in codeword order as signed bytes, zero-padded to a multiple of 8 bytes
  static function int unsigned harq_bytes_of(int unsigned n);
    return kfec_ref_util::pad8(n);
  endfunction

  // Start of the region of block r, after pad8(N) bytes for each earlier block
  static function longint unsigned harq_offset(int unsigned n, int unsigned block);
    return longint'(block) * harq_bytes_of(n);
  endfunction

  static function kfec_ref_bytes_t harq_bytes(const ref int lambda[]);
    kfec_ref_bytes_t bytes;
    foreach (lambda[p]) bytes.push_back(8'(lambda[p]));
    while (bytes.size() % 8 != 0) bytes.push_back(8'h00);
    return bytes;
  endfunction

  // LLR BUFFER PLACE
  // Position p = c Z + r sits in bank r mod 8 at offset c ceil(Z/8) + (r >> 3). Banks 0 to 3
  // are the systematic banks, 4 to 7 the parity-1 field of the parity banks 0 to 3.
  static function void buffer_place(int unsigned p, int unsigned z, output int unsigned bank,
                                    output int unsigned offset);
    int unsigned c = p / z;
    int unsigned r = p % z;
    bank   = r % LLR_BANKS;
    offset = c * ((z + LLR_BANKS - 1) / LLR_BANKS) + (r >> 3);
  endfunction

endclass
