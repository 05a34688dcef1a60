// Flit read from a data buffer line; data returns in request order.
interface lhn_buf_rd_if;
  import lhn_pkg::*;

  logic                      req_valid;
  logic                      req_ready;
  logic [         TRK_W-1:0] req_trk;
  logic                      req_idx;
  logic                      rsp_valid;
  logic                      rsp_ready;
  logic [   FLIT_DATA_W-1:0] rsp_data;
  logic [WORDS_PER_FLIT-1:0] rsp_poison;
  logic [    FLIT_BYTES-1:0] rsp_strb;  // bytes of the flit that hold line data

  modport reader(
      output req_valid,
      input req_ready,
      output req_trk,
      output req_idx,
      input rsp_valid,
      output rsp_ready,
      input rsp_data,
      input rsp_poison,
      input rsp_strb
  );

  modport buffer(
      input req_valid,
      output req_ready,
      input req_trk,
      input req_idx,
      output rsp_valid,
      input rsp_ready,
      output rsp_data,
      output rsp_poison,
      output rsp_strb
  );
endinterface
