// ls_ctl_if: ls_cmd to the units. One-cycle strobes that start a capture or a solve and that
// carry ABORT; op_done comes back from ls_report when the operation's last word leaves on res.
interface ls_ctl_if;
  import lin_solve_pkg::*;

  logic cap_start;  // strobe: start a capture of cap_len samples
  logic [LEN_W-1:0] cap_len;  // T, held from cap_start on
  logic solve_start;  // strobe: start a solve of the window
  logic op_abort;  // strobe: ABORT; ignored by a unit with nothing running
  logic op_done;  // the running operation's last result word is taken on res

  modport cmd(  // ls_cmd drives the strobes
      output cap_start,
      output cap_len,
      output solve_start,
      output op_abort,
      input op_done
  );

  modport capture(  // ls_capture
      input cap_start,
      input cap_len,
      input op_abort
  );

  modport eqgen(  // ls_eqgen
      input solve_start,
      input op_abort
  );

  modport elim(  // ls_elim
      input solve_start,
      input op_abort
  );

  modport report(  // ls_report returns op_done
      input solve_start,
      output op_done
  );
endinterface
