// Directory array definitions

package bzd_dirarray_pkg;
  import bzd_pkg::*;

  localparam int unsigned KEY_CHECK_W = KEY_CODE_W - KEY_DATA_W;
  localparam int unsigned BODY_CHECK_W = BODY_CODE_W - BODY_DATA_W;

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
