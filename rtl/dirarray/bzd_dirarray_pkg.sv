// Directory array definitions

package bzd_dirarray_pkg;
  import bzd_pkg::*;

  localparam int unsigned KEY_CHECK_W = KEY_CODE_W - KEY_DATA_W;
  localparam int unsigned BODY_CHECK_W = BODY_CODE_W - BODY_DATA_W;

  // Ways per write record. A decision writes at most three ways (hit, new or
  // extended, fold target) and the array reports at most one corrected way for
  // write-back, so a record never needs more.
  localparam int unsigned WB_LANES = 4;

  // One way as read from its macro, with syndromes formed in S2
  typedef struct packed {
    logic [KEY_CODE_W-1:0]   key_a;
    logic [KEY_CODE_W-1:0]   key_b;
    logic [BODY_CODE_W-1:0]  body;
    logic [KEY_CHECK_W-1:0]  key_a_syn;
    logic [KEY_CHECK_W-1:0]  key_b_syn;
    logic [BODY_CHECK_W-1:0] body_syn;
  } bzd_way_read_t;

endpackage
