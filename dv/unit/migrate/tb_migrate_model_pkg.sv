// Line codec and layout chooser of the testbench, written from the interface specification
package tb_migrate_model_pkg;
  import imc_pkg::*;

  typedef logic [DATA_W-1:0] line_t;
  typedef line_t page_t[LINES_PER_PAGE];

  function automatic logic [63:0] word64(input line_t line, input int j);
    return line[64*j+:64];
  endfunction

  function automatic logic [31:0] word32(input line_t line, input int j);
    return line[32*j+:32];
  endfunction

  function automatic bit delta64_fits(input line_t line, input int bits);
    for (int j = 1; j < 8; j++) begin
      longint delta;
      longint low;
      delta = longint'(word64(line, j) - word64(line, 0));
      low   = (delta << (64 - bits)) >>> (64 - bits);
      if (low != delta) return 0;
    end
    return 1;
  endfunction

  function automatic bit delta32_fits8(input line_t line);
    for (int j = 1; j < 16; j++) begin
      int delta;
      delta = int'(word32(line, j) - word32(line, 0));
      if (delta < -128 || delta > 127) return 0;
    end
    return 1;
  endfunction

  function automatic bit is_rep8(input line_t line);
    for (int j = 1; j < 8; j++) begin
      if (word64(line, j) != word64(line, 0)) return 0;
    end
    return 1;
  endfunction

  function automatic bit fits16(input line_t line);
    return is_rep8(line) || delta64_fits(line, 8);
  endfunction

  function automatic bit fits32(input line_t line);
    return fits16(line) || delta32_fits8(line) || delta64_fits(line, 16) || delta64_fits(line, 24);
  endfunction

  // Slot image of a line that fits 32 B, bytes past the encoding are zero
  function automatic logic [255:0] encode(input line_t line);
    logic [255:0] image;
    image = '0;
    if (is_rep8(line)) begin
      image[7:0]  = 8'h01;
      image[71:8] = word64(line, 0);
    end else if (delta64_fits(line, 8)) begin
      image[7:0]  = 8'h02;
      image[71:8] = word64(line, 0);
      for (int j = 1; j < 8; j++) image[72+8*(j-1)+:8] = 8'(word64(line, j) - word64(line, 0));
    end else if (delta32_fits8(line)) begin
      image[7:0]  = 8'h03;
      image[39:8] = word32(line, 0);
      for (int j = 1; j < 16; j++) image[40+8*(j-1)+:8] = 8'(word32(line, j) - word32(line, 0));
    end else if (delta64_fits(line, 16)) begin
      image[7:0]  = 8'h04;
      image[71:8] = word64(line, 0);
      for (int j = 1; j < 8; j++) begin
        image[72+16*(j-1)+:16] = 16'(word64(line, j) - word64(line, 0));
      end
    end else begin
      image[7:0]  = 8'h05;
      image[71:8] = word64(line, 0);
      for (int j = 1; j < 8; j++) begin
        image[72+24*(j-1)+:24] = 24'(word64(line, j) - word64(line, 0));
      end
    end
    return image;
  endfunction

  function automatic longint sext(input logic [63:0] value, input int bits);
    return (longint'(value) << (64 - bits)) >>> (64 - bits);
  endfunction

  // Decode a slot; bad is set for a header the slot size cannot hold
  function automatic line_t decode(input logic [255:0] slot, input int size, output bit bad);
    line_t line;
    logic [63:0] base;
    logic [31:0] half;
    bad  = 0;
    line = '0;
    base = slot[71:8];
    half = slot[39:8];
    case (slot[7:0])
      8'h01:   for (int j = 0; j < 8; j++) line[64*j+:64] = base;
      8'h02: begin
        line[63:0] = base;
        for (int j = 1; j < 8; j++) line[64*j+:64] = base + sext(64'(slot[72+8*(j-1)+:8]), 8);
      end
      8'h03: begin
        line[31:0] = half;
        for (int j = 1; j < 16; j++) begin
          line[32*j+:32] = half + 32'(sext(64'(slot[40+8*(j-1)+:8]), 8));
        end
      end
      8'h04: begin
        line[63:0] = base;
        for (int j = 1; j < 8; j++) line[64*j+:64] = base + sext(64'(slot[72+16*(j-1)+:16]), 16);
      end
      8'h05: begin
        line[63:0] = base;
        for (int j = 1; j < 8; j++) line[64*j+:64] = base + sext(64'(slot[72+24*(j-1)+:24]), 24);
      end
      default: bad = 1;
    endcase
    if (size == 16 && slot[7:0] > 8'h02) bad = 1;
    return line;
  endfunction

  // Layout of a page as the specification's chooser picks it; the pointer is left zero
  function automatic entry_t choose(input page_t page, input logic [TENANT_W-1:0] owner);
    entry_t entry;
    int nonzero;
    int miss[3][$];
    int best_size;
    int best_class;
    int best_exc;
    logic [63:0] zero_map;
    entry    = '0;
    nonzero  = 0;
    zero_map = '0;
    for (int i = 0; i < 64; i++) begin
      if (page[i] == '0) begin
        zero_map[i] = 1;
      end else begin
        nonzero++;
        miss[0].push_back(i);
        if (!fits16(page[i])) miss[1].push_back(i);
        if (!fits32(page[i])) miss[2].push_back(i);
      end
    end
    if (nonzero == 0) return entry;
    best_class = 99;
    best_size  = 64;
    best_exc   = 0;
    foreach (miss[k]) begin
      int size;
      int bytes;
      int cls;
      size = (k == 0) ? 0 : (k == 1) ? 16 : 32;
      if (miss[k].size() > 8) continue;
      bytes = 64 * size + 64 * miss[k].size();
      cls   = 0;
      while ((64 << cls) < bytes) cls++;
      if (cls < best_class) begin
        best_class = cls;
        best_size  = size;
        best_exc   = k;
      end
    end
    if (6 < best_class) begin
      best_class = 6;
      best_size  = 64;
    end
    entry.ptype = PAGE_HOT;
    entry.owner = owner;
    entry.zero_map = zero_map;
    entry.layout.hot.chunk_class = chunk_class_e'(best_class);
    entry.layout.hot.slot_size = (best_size == 0) ? SLOT_0 : (best_size == 16) ? SLOT_16 :
                                 (best_size == 32) ? SLOT_32 : SLOT_64;
    begin
      int room;
      room = ((64 << best_class) - 64 * best_size) / 64;
      entry.layout.hot.exc_cap = 4'((room > 8) ? 8 : room);
    end
    if (best_size != 64) begin
      entry.layout.hot.exc_count = 4'(miss[best_exc].size());
      for (int k = 0; k < miss[best_exc].size(); k++)
      entry.layout.hot.exc_line[k] = 6'(miss[best_exc][k]);
    end
    return entry;
  endfunction

  function automatic int slot_size_bytes(input slot_size_e size);
    case (size)
      SLOT_16: return 16;
      SLOT_32: return 32;
      SLOT_64: return 64;
      default: return 0;
    endcase
  endfunction

  // LZ4 block format, written from the format description: a greedy encoder that keeps the
  // end-of-block rules (no match starts in the last 12 bytes, the last 5 bytes are literals)
  // and a decoder that rejects every malformed stream
  typedef byte unsigned bytes_t[$];

  function automatic void put_length(ref bytes_t out, input int value);
    while (value >= 255) begin
      out.push_back(8'd255);
      value -= 255;
    end
    out.push_back(8'(value));
  endfunction

  function automatic void put_sequence(ref bytes_t out, input bytes_t block, input int lit_start,
                                       input int lit_count, input int offset, input int match);
    byte unsigned token;
    token = 8'((lit_count >= 15 ? 15 : lit_count) << 4);
    if (match > 0) token |= 8'((match - 4 >= 15) ? 15 : match - 4);
    out.push_back(token);
    if (lit_count >= 15) put_length(out, lit_count - 15);
    for (int k = 0; k < lit_count; k++) out.push_back(block[lit_start+k]);
    if (match > 0) begin
      out.push_back(8'(offset));
      out.push_back(8'(offset >> 8));
      if (match - 4 >= 15) put_length(out, match - 19);
    end
  endfunction

  function automatic bytes_t lz4_encode(input bytes_t block);
    bytes_t out;
    int last_pos[int unsigned];
    int anchor;
    int pos;
    int size;
    size = block.size();
    anchor = 0;
    pos = 0;
    while (pos + 12 <= size) begin
      int unsigned key;
      int candidate;
      key = {block[pos+3], block[pos+2], block[pos+1], block[pos]};
      candidate = last_pos.exists(key) ? last_pos[key] : -1;
      last_pos[key] = pos;
      if (candidate >= 0 && pos - candidate <= 65535) begin
        int length;
        length = 4;
        while (pos + length < size - 5 && block[candidate+length] == block[pos+length]) length++;
        put_sequence(out, block, anchor, pos - anchor, pos - candidate, length);
        for (int k = 1; k < length && pos + k + 4 <= size; k++) begin
          last_pos[{block[pos+k+3], block[pos+k+2], block[pos+k+1], block[pos+k]}] = pos + k;
        end
        pos += length;
        anchor = pos;
      end else begin
        pos++;
      end
    end
    put_sequence(out, block, anchor, size - anchor, 0, 0);
    return out;
  endfunction

  function automatic bytes_t lz4_decode(input bytes_t stream, input int size, output bit bad);
    bytes_t out;
    int in;
    bad = 0;
    in  = 0;
    while (1) begin
      int lit;
      int match;
      int offset;
      byte unsigned token;
      if (in >= stream.size()) begin
        bad = 1;
        return out;
      end
      token = stream[in++];
      lit = token >> 4;
      if (lit == 15) begin
        byte unsigned extra;
        do begin
          if (in >= stream.size()) begin
            bad = 1;
            return out;
          end
          extra = stream[in++];
          lit += extra;
        end while (extra == 255);
      end
      if (in + lit > stream.size() || out.size() + lit > size) begin
        bad = 1;
        return out;
      end
      for (int k = 0; k < lit; k++) out.push_back(stream[in++]);
      if (in == stream.size()) begin
        if (out.size() != size || lit < 5) bad = 1;
        return out;
      end
      if (in + 2 > stream.size()) begin
        bad = 1;
        return out;
      end
      offset = stream[in] | (int'(stream[in+1]) << 8);
      in += 2;
      match = (token & 15) + 4;
      if ((token & 15) == 15) begin
        byte unsigned extra;
        do begin
          if (in >= stream.size()) begin
            bad = 1;
            return out;
          end
          extra = stream[in++];
          match += extra;
        end while (extra == 255);
      end
      if (offset == 0 || offset > out.size() || out.size() + match > size - 5 ||
          out.size() > size - 12) begin
        bad = 1;
        return out;
      end
      for (int k = 0; k < match; k++) out.push_back(out[out.size()-offset]);
    end
    return out;
  endfunction

endpackage
