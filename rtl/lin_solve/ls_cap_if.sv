// ls_cap_if: the end of a capture, from ls_capture. done is a one-cycle strobe; the fields hold
// from done until the next capture starts.
interface ls_cap_if;
  import lin_solve_pkg::*;

  logic done;
  logic [ST_W-1:0] status;  // ST_CAPTURED, ST_TIMEOUT or ST_ABORTED
  logic [LEN_W-1:0] taken;  // samples stored
  logic [LEN_W-1:0] length;  // T asked for

  modport capture(  // ls_capture
      output done,
      output status,
      output taken,
      output length
  );

  modport cmd(  // ls_cmd: window length
      input done,
      input status,
      input length
  );

  modport report(  // ls_report: CAPTURE word
      input done,
      input status,
      input taken,
      input length
  );
endinterface
