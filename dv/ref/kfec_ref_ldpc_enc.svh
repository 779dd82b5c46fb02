// LDPC ENCODER
// General GF(2) elimination of the parity part: H = [Hs Hp], Hp square of mb Z rows. The
// inverse of Hp is formed once per table, and a codeword is c = [u, Hp^-1 Hs u]. A table
// whose parity part is singular does not encode (ok = 0).
class kfec_ref_ldpc_enc;

  typedef bit [63:0] kfec_ref_words_t[];

  kfec_ref_ldpc_code code;
  bit ok;
  int unsigned rank;
  protected int unsigned m;  // parity bits, mb Z
  protected int unsigned row_words;
  protected kfec_ref_words_t inverse[];  // row i of Hp^-1, m bits

  function new(kfec_ref_ldpc_code code);
    this.code = code;
    m = code.mb * code.z;
    row_words = (m + 63) / 64;
    invert();
  endfunction

  // Check row of block row i and row r in the table's own block-row order
  protected function void invert();
    kfec_ref_words_t left[];
    kfec_ref_words_t right[];
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int unsigned z = code.z;
    int unsigned kb = code.kb();

    left  = new[m];
    right = new[m];
    foreach (left[i]) begin
      left[i]  = new[row_words];
      right[i] = new[row_words];
      foreach (left[i][w]) begin
        left[i][w]  = '0;
        right[i][w] = '0;
      end
      right[i][i/64][i%64] = 1'b1;
    end
    code.rows(first, weight);
    foreach (first[i]) begin
      for (int unsigned r = 0; r < z; r++) begin
        for (int j = first[i]; j < first[i] + weight[i]; j++) begin
          if (code.column[j] >= kb) begin
            int unsigned bit_index = (code.column[j] - kb) * z + (r + code.shift[j]) % z;
            left[i*z+r][bit_index/64][bit_index%64] ^= 1'b1;
          end
        end
      end
    end

    // GAUSS-JORDAN
    rank = 0;
    for (int unsigned col = 0; col < m; col++) begin
      int pivot = -1;
      for (int unsigned row = rank; row < m; row++) begin
        if (left[row][col/64][col%64]) begin
          pivot = row;
          break;
        end
      end
      if (pivot < 0) continue;
      if (pivot != int'(rank)) begin
        kfec_ref_words_t swap = left[pivot];
        left[pivot] = left[rank];
        left[rank] = swap;
        swap = right[pivot];
        right[pivot] = right[rank];
        right[rank] = swap;
      end
      for (int unsigned row = 0; row < m; row++) begin
        if (row != rank && left[row][col/64][col%64]) begin
          for (int unsigned w = 0; w < row_words; w++) begin
            left[row][w]  ^= left[rank][w];
            right[row][w] ^= right[rank][w];
          end
        end
      end
      rank++;
    end
    ok = (rank == m);
    inverse = right;
  endfunction

  // Syndrome of the info part, one bit per check row
  protected function void info_syndrome(const ref bit info[], output bit [63:0] syndrome[]);
    kfec_ref_ints_t first;
    kfec_ref_ints_t weight;
    int unsigned z = code.z;
    int unsigned kb = code.kb();
    syndrome = new[row_words];
    foreach (syndrome[w]) syndrome[w] = '0;
    code.rows(first, weight);
    foreach (first[i]) begin
      for (int unsigned r = 0; r < z; r++) begin
        bit sum = 1'b0;
        for (int j = first[i]; j < first[i] + weight[i]; j++) begin
          if (code.column[j] < kb) sum ^= info[code.column[j]*z+(r+code.shift[j])%z];
        end
        syndrome[(i*z+r)/64][(i*z+r)%64] = sum;
      end
    end
  endfunction

  // Codeword of N bits from K info bits
  function void encode(const ref bit info[], output bit word[]);
    bit [63:0] syndrome[];
    int unsigned k = code.k();
    word = new[code.n()];
    foreach (info[i]) word[i] = info[i];
    info_syndrome(info, syndrome);
    for (int unsigned i = 0; i < m; i++) begin
      bit [63:0] acc = '0;
      for (int unsigned w = 0; w < row_words; w++) acc ^= inverse[i][w] & syndrome[w];
      word[k+i] = ^acc;
    end
  endfunction

  // Queue form for callers that build data with the bit helpers
  function kfec_ref_bits_t encode_bits(kfec_ref_bits_t info);
    bit data[];
    bit word[];
    kfec_ref_bits_t result;
    data = new[info.size()];
    foreach (info[i]) data[i] = info[i];
    encode(data, word);
    foreach (word[i]) result.push_back(word[i]);
    return result;
  endfunction

endclass
