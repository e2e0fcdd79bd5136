// Block buffers in ingress, drained by the LLC port

interface bzd_buf_if;
  import bzd_pkg::*;

  // Write of response data (FwdData, WbData) to the LLC
  logic wr_valid;
  logic wr_ready;
  bzd_llc_cmd_t wr_cmd;
  logic sent_valid;

  // Buffer read at the LLC port
  logic [BUF_W-1:0] rd_id;
  logic [BLOCK_BITS-1:0] rd_data;

  // Buffer release
  logic free_valid;
  logic [BUF_W-1:0] free_id;

  modport ingress(
      output wr_valid,
      input wr_ready,
      output wr_cmd,
      input sent_valid,
      input rd_id,
      output rd_data,
      input free_valid,
      input free_id
  );

  modport protocol(
      input wr_valid,
      output wr_ready,
      input wr_cmd,
      output sent_valid,
      output rd_id,
      input rd_data,
      output free_valid,
      output free_id
  );
endinterface
