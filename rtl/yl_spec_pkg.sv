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

  // Frame header from the preamble word on, long enough for a SYN with options. The
  // speculative staging path keeps the low 8 words of it.
  localparam int unsigned HDR_WORDS = 9;
  localparam int unsigned HDR_W = 64 * HDR_WORDS;
  localparam int unsigned HDR_ROWS_W = 512;

  typedef logic [HDR_W-1:0] frame_hdr_t;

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

  function automatic frame_hdr_t put16(frame_hdr_t hdr, int unsigned pos, logic [15:0] value);
    hdr[8*pos+:8]     = value[15:8];
    hdr[8*(pos+1)+:8] = value[7:0];
    return hdr;
  endfunction

  function automatic frame_hdr_t put32(frame_hdr_t hdr, int unsigned pos, logic [31:0] value);
    hdr = put16(hdr, pos, value[31:16]);
    hdr = put16(hdr, pos + 2, value[15:0]);
    return hdr;
  endfunction

  // Overlay the per-frame fields on the two session header rows
  function automatic frame_hdr_t place_fields(logic [HDR_ROWS_W-1:0] rows, int unsigned ip_base,
                                              hdr_fields_t f);
    frame_hdr_t hdr;
    hdr = frame_hdr_t'(rows);
    hdr[8*60+:32] = '0;
    hdr = put16(hdr, ip_base + OFF_IP_LEN, f.ip_len);
    hdr = put16(hdr, ip_base + OFF_IP_CSUM, f.ip_csum);
    hdr = put32(hdr, ip_base + OFF_SEQ, f.seq);
    hdr = put32(hdr, ip_base + OFF_ACK, f.ack);
    hdr = put16(hdr, ip_base + OFF_DOFF, f.flag_word);
    hdr = put16(hdr, ip_base + OFF_WND, f.wnd);
    if (f.syn) begin
      hdr = put16(hdr, ip_base + OFF_OPT, 16'h0204);
      hdr = put16(hdr, ip_base + OFF_OPT + 2, f.mss);
      hdr = put16(hdr, ip_base + OFF_OPT + 4, 16'h0103);
      hdr = put16(hdr, ip_base + OFF_OPT + 6, {8'h03, 4'h0, f.wscale});
    end
    return hdr;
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
