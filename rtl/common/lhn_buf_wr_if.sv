// Flit write into a data buffer line (memory read data).
interface lhn_buf_wr_if;
  import lhn_pkg::*;

  logic                      valid;
  logic                      ready;
  logic [         TRK_W-1:0] trk;
  logic                      idx;
  logic [   FLIT_DATA_W-1:0] data;
  logic [WORDS_PER_FLIT-1:0] poison;

  modport writer(output valid, input ready, output trk, output idx, output data, output poison);
  modport buffer(input valid, output ready, input trk, input idx, input data, input poison);
endinterface
