// word_stream_if: a valid/ready stream of 32-bit result words from one source into res_tx.
// valid never waits for ready; data holds while valid is high and ready is low.
interface word_stream_if;
  logic valid;
  logic ready;
  logic [31:0] data;

  modport src(
      output valid,  // a word is offered
      output data,  // held while valid and not ready
      input ready  // the word is taken in a cycle with valid and ready
  );
  modport dst(
      input valid,  // a word is offered by the source
      input data,
      output ready  // the sink's grant; the word moves when valid and ready are both high
  );
endinterface
