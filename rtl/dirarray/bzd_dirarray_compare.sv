// Way patch and compare

module bzd_dirarray_compare
  import bzd_pkg::*;
(
    // Corrected way and the youngest buffered write to it
    input  bzd_entry_t              read_entry,
    input  logic       [       1:0] read_ecc,
    input  logic                    patch_hit,
    input  bzd_entry_t              patch_entry,
    // Compare key
    input  logic       [ TAG_W-1:0] tag,
    input  logic       [       3:0] rbi,
    input  logic       [ TAG_W-1:0] upper_mask,
    input  logic       [CORE_W-1:0] requester,
    // Results
    output bzd_entry_t              entry,
    output logic       [       1:0] ecc,
    output logic                    blk_hit,
    output logic                    reg_match,
    output logic                    reg_bit,
    output logic                    reg_own
);

  logic                    usable;
  logic [GROUP_BLOCKS-1:0] presence;

  // Replace the way with its buffered write
  assign entry = patch_hit ? patch_entry : read_entry;
  assign ecc = patch_hit ? ECC_OK : read_ecc;
  assign usable = entry.key.valid && (ecc == ECC_OK || ecc == ECC_CORR);

  // Match block and region formats
  assign blk_hit = usable && entry.key.fmt == FMT_BLOCK && entry.key.tag == tag;
  assign reg_match = usable && entry.key.fmt == FMT_REGION &&
      ((entry.key.tag ^ tag) & upper_mask) == '0;
  assign presence = bzd_presence(entry.body);
  assign reg_bit = reg_match && presence[rbi];
  assign reg_own = reg_match && bzd_owner(entry.body) == requester;

endmodule
