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

  // Ones' complement add, end-around carry by carry select
  function automatic csum_t eac_add(csum_t a, csum_t b);
    logic  [16:0] plain;
    csum_t        plus_one;
    plain    = {1'b0, a} + {1'b0, b};
    plus_one = a + b + 16'd1;
    return plain[16] ? plus_one[15:0] : plain[15:0];
  endfunction

  // Fold a wide integer sum to 16 bits
  function automatic csum_t fold24(logic [23:0] value);
    logic [16:0] once;
    once = {1'b0, value[15:0]} + {9'd0, value[23:16]};
    return once[15:0] + {15'd0, once[16]};
  endfunction

endpackage
