// Speculative path types and checksum arithmetic

package yl_spec_pkg;

  import yl_pkg::*;

  // Order template geometry
  localparam int unsigned TPL_LEN_W = 9;
  localparam int unsigned TPL_ROWS = TEMPLATE_BYTES / LINE_BYTES;
  localparam int unsigned TPL_ROW_W = $clog2(TPL_ROWS);
  localparam int unsigned TPL_ADDR_W = TEMPLATE_W + TPL_ROW_W;
  localparam int unsigned NUM_SUBSETS = 2 ** NUM_FIELDS;

  // Frame word index, enough for the longest speculative frame
  localparam int unsigned WORD_W = 6;

  typedef logic [TPL_LEN_W-1:0] tpl_len_t;
  typedef logic [WORD_W-1:0] word_idx_t;

  typedef struct packed {
    logic       used;
    logic [3:0] width;
    logic [7:0] offset;
  } tpl_field_t;

  typedef struct packed {
    logic                        valid;
    tpl_len_t                    len;
    tpl_field_t [NUM_FIELDS-1:0] field;
  } tpl_desc_t;

  // Frame geometry in bytes, counted from the destination MAC address
  localparam int unsigned ETH_HDR_BYTES = 14;
  localparam int unsigned VLAN_TAG_BYTES = 4;
  localparam int unsigned IP_HDR_BYTES = 20;
  localparam int unsigned TCP_HDR_BYTES = 20;
  localparam int unsigned SYN_OPT_BYTES = 8;
  localparam int unsigned PAYLOAD_BYTE = ETH_HDR_BYTES + IP_HDR_BYTES + TCP_HDR_BYTES;

  // Bytes of the session header rows that hold the stored partial sums
  localparam int unsigned SUMS_BYTE = 60;

  // Frame header as words, long enough for a SYN with options. The speculative staging path
  // keeps the low 8 words of it.
  localparam int unsigned HDR_WORDS = 9;

  typedef logic [HDR_WORDS-1:0][63:0] frame_hdr_t;

  // Byte offsets from the start of the IPv4 header
  localparam int unsigned OFF_IP_LEN = 2;
  localparam int unsigned OFF_IP_CSUM = 10;
  localparam int unsigned OFF_SEQ = 24;
  localparam int unsigned OFF_ACK = 28;
  localparam int unsigned OFF_DOFF = 32;
  localparam int unsigned OFF_WND = 34;
  localparam int unsigned OFF_TCP_CSUM = 36;
  localparam int unsigned OFF_OPT = 40;

  // Per-frame header fields
  typedef struct packed {
    logic [15:0] ip_len;
    csum_t       ip_csum;
    seq_t        seq;
    seq_t        ack;
    logic [15:0] flag_word;
    logic [15:0] wnd;
    logic        syn;
    logic [15:0] mss;
    logic [3:0]  wscale;
  } hdr_fields_t;

  // Write the bytes of a big-endian 16-bit field that fall in word w of a header. A header of any
  // length is built by calling these for each of its words.
  function automatic logic [63:0] put16(logic [63:0] word, int unsigned w, int unsigned pos,
                                        logic [15:0] value);
    if ((pos >> 3) == w) word[8*(pos&7)+:8] = value[15:8];
    if (((pos + 1) >> 3) == w) word[8*((pos+1)&7)+:8] = value[7:0];
    return word;
  endfunction

  function automatic logic [63:0] put32(logic [63:0] word, int unsigned w, int unsigned pos,
                                        logic [31:0] value);
    word = put16(word, w, pos, value[31:16]);
    word = put16(word, w, pos + 2, value[15:0]);
    return word;
  endfunction

  // Overlay the per-frame fields on word w of the session header rows
  function automatic logic [63:0] place_fields(logic [63:0] word, int unsigned w,
                                               int unsigned ip_base, hdr_fields_t f);
    if (w == SUMS_BYTE / 8) word[8*(SUMS_BYTE%8)+:32] = '0;
    word = put16(word, w, ip_base + OFF_IP_LEN, f.ip_len);
    word = put16(word, w, ip_base + OFF_IP_CSUM, f.ip_csum);
    word = put32(word, w, ip_base + OFF_SEQ, f.seq);
    word = put32(word, w, ip_base + OFF_ACK, f.ack);
    word = put16(word, w, ip_base + OFF_DOFF, f.flag_word);
    word = put16(word, w, ip_base + OFF_WND, f.wnd);
    if (f.syn) begin
      word = put16(word, w, ip_base + OFF_OPT, 16'h0204);
      word = put16(word, w, ip_base + OFF_OPT + 2, f.mss);
      word = put16(word, w, ip_base + OFF_OPT + 4, 16'h0103);
      word = put16(word, w, ip_base + OFF_OPT + 6, {8'h03, 4'h0, f.wscale});
    end
    return word;
  endfunction

  // Swap the bytes of a 16-bit word
  function automatic csum_t swap16(csum_t value);
    return {value[7:0], value[15:8]};
  endfunction

  // Ones' complement carry-save step, the carry out of bit 15 wraps to bit 0
  function automatic logic [31:0] eac_csa(csum_t a, csum_t b, csum_t c);
    csum_t sum;
    csum_t carry;
    sum   = a ^ b ^ c;
    carry = (a & b) | (a & c) | (b & c);
    return {sum, carry[14:0], carry[15]};
  endfunction

endpackage
