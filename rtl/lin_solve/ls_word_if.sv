// ls_word_if: a valid/ready stream of 32-bit result words. valid never waits for ready; data
// holds while valid is high and ready is low.
interface ls_word_if;
  logic valid;
  logic ready;
  logic [31:0] data;

  modport src(  // word source
      output valid,
      output data,
      input ready
  );

  modport dst(  // word sink
      input valid,
      input data,
      output ready
  );
endinterface
