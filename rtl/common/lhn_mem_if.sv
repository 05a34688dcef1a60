// Memory jobs from the tracker to the AXI master and write completions back.
// Read completion is reported by the data buffer once the line is stored.
interface lhn_mem_if;
  import lhn_pkg::*;

  // READ
  logic                    rd_valid;
  logic                    rd_ready;
  logic [       TRK_W-1:0] rd_trk;
  logic [      LINE_W-1:0] rd_line;

  // WRITE (data is read from the tracker's buffer line)
  logic                    wr_valid;
  logic                    wr_ready;
  logic [       TRK_W-1:0] wr_trk;
  logic [      LINE_W-1:0] wr_line;
  logic [2*FLIT_BYTES-1:0] wr_strb;

  // WRITE RESPONSE
  logic                    wr_done_valid;
  logic [       TRK_W-1:0] wr_done_trk;
  logic                    wr_done_err;

  modport memport(
      input rd_valid,
      output rd_ready,
      input rd_trk,
      input rd_line,
      input wr_valid,
      output wr_ready,
      input wr_trk,
      input wr_line,
      input wr_strb,
      output wr_done_valid,
      output wr_done_trk,
      output wr_done_err
  );

  modport tracker(
      output rd_valid,
      input rd_ready,
      output rd_trk,
      output rd_line,
      output wr_valid,
      input wr_ready,
      output wr_trk,
      output wr_line,
      output wr_strb,
      input wr_done_valid,
      input wr_done_trk,
      input wr_done_err
  );
endinterface
