// word_stream_if: a valid/ready stream of 32-bit result words from one source into res_tx.
// valid never waits for ready; data holds while valid is high and ready is low.
interface word_stream_if;
  logic valid;
  logic ready;
  logic [31:0] data;

  modport src(output valid, output data, input ready);
  modport dst(input valid, input data, output ready);
endinterface
