// testbench code mixes the package's sized constants with int on purpose
/* verilator lint_off WIDTHEXPAND */
/* verilator lint_off WIDTHTRUNC */
package enm_code_model_pkg;
  import enm_pkg::*;
  import enm_code_pkg::*;

  typedef bit [PayloadBits-1:0] payload_t;
  typedef bit [NumSteps-1:0] info_t;
  typedef bit [NumPositions-1:0] mother_t;
  typedef int position_list_t[$];

  class enm_code;

    static position_list_t positions[NumIncs];
    static bit tables_built;

    static function bit [CrcBits-1:0] crc24(payload_t payload);
      bit [CrcBits-1:0] state = CrcInit;
      for (int i = 0; i < PayloadBits; i++) begin
        bit feedback = state[CrcBits-1] ^ payload[i];
        state = state << 1;
        if (feedback) state ^= CrcPoly;
      end
      return state;
    endfunction

    // crc check over payload and appended crc bits, as the receiver runs it
    static function bit crc_passes(bit [InfoBits-1:0] frame);
      bit [CrcBits-1:0] state = CrcInit;
      for (int i = 0; i < InfoBits; i++) begin
        bit feedback = state[CrcBits-1] ^ frame[i];
        state = state << 1;
        if (feedback) state ^= CrcPoly;
      end
      return state == '0;
    endfunction

    static function info_t info_bits(payload_t payload);
      info_t u = '0;
      bit [CrcBits-1:0] crc = crc24(payload);
      u[PayloadBits-1:0] = payload;
      for (int i = 0; i < CrcBits; i++) u[PayloadBits+i] = crc[CrcBits-1-i];
      return u;
    endfunction

    static function mother_t encode(info_t u);
      mother_t c;
      bit [6:0] state = '0;

      // bit 6 holds u[t] and bit 0 u[t-6], as the generators' msb to lsb
      for (int t = 0; t < NumSteps; t++) begin
        state = {u[t], state[6:1]};
        c[3*t] = ^(state & Gen0);
        c[3*t+1] = ^(state & Gen1);
        c[3*t+2] = ^(state & Gen2);
      end
      return c;
    endfunction

    static function mother_t encode_payload(payload_t payload);
      return encode(info_bits(payload));
    endfunction

    static function int inc_of_position(int position);
      int step = position / MotherRate;
      int output_index = position % MotherRate;
      int pattern = MotherRate * (step % PeriodSteps) + output_index;
      return int'(PunctInc[pattern]);
    endfunction

    static function void build_tables();
      if (tables_built) return;
      for (int k = 0; k < NumIncs; k++) positions[k].delete();
      for (int p = 0; p < NumPositions; p++) positions[inc_of_position(p)].push_back(p);
      tables_built = 1;
    endfunction

    static function int inc_length(int k);
      build_tables();
      return positions[k].size();
    endfunction

    // transmitted element i is element (b + a i) mod n of the increment in mother order
    static function int interleave(int k, int i);
      longint n = inc_length(k);
      return int'((longint'(IlvStart[k]) + longint'(IlvStep[k]) * i) % n);
    endfunction

    static function int tx_position(int k, int i);
      build_tables();
      return positions[k][interleave(k, i)];
    endfunction

    static function void tx_bits(payload_t payload, int k, ref bit bits[$]);
      mother_t c = encode_payload(payload);
      int n = inc_length(k);
      bits.delete();
      for (int i = 0; i < n; i++) bits.push_back(c[tx_position(k, i)]);
    endfunction

    // the package tables against the code as specified
    static function int self_check();
      int errors = 0;
      int total = 0;
      payload_t payload;
      for (int k = 0; k < NumIncs; k++) begin
        total += inc_length(k);
        if (inc_length(k) != int'(IncLen[k])) errors++;
      end
      if (total != NumPositions) errors++;
      for (int trial = 0; trial < 4; trial++) begin
        info_t u;
        int flip;
        for (int w = 0; w < PayloadWords; w++) payload[32*w+:32] = $urandom;
        u = info_bits(payload);
        if (!crc_passes(u[InfoBits-1:0])) errors++;
        flip = $urandom % InfoBits;
        u[flip] = !u[flip];
        if (crc_passes(u[InfoBits-1:0])) errors++;
      end
      if (crc_passes('0)) errors++;
      return errors;
    endfunction

    static function int scale_llr(int x, int scale);
      int magnitude = x < 0 ? -x : x;
      int y = (magnitude * scale + 128) / 256;
      if (y > LlrMax) y = LlrMax;
      return x < 0 ? -y : y;
    endfunction

    static function int saturate(int x, int limit);
      if (x > limit) return limit;
      if (x < -limit) return -limit;
      return x;
    endfunction

  endclass

endpackage
