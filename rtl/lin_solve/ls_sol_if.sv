// ls_sol_if: ls_elim to ls_report. Query results one per cycle, then the end of the solve with
// its rank and, if the equations contradict each other, the tag of the first bad one.
interface ls_sol_if;
  import lin_solve_pkg::*;

  logic q_valid;  // strobe: a query result
  logic q_final;  // 0: s(0) query, 1: s(T) query
  logic [INDEX_W-1:0] q_index;  // state bit
  logic q_known;  // the bit is determined
  logic q_value;  // its value, 0 when not determined
  logic done;  // strobe: the solve has ended
  logic aborted;  // held from done: ended by ABORT
  logic inconsistent;  // held from done
  logic [RANK_W-1:0] rank;
  logic [SAMPLE_W-1:0] bad_sample;
  logic [OUT_W-1:0] bad_output;

  modport elim(  // ls_elim
      output q_valid,
      output q_final,
      output q_index,
      output q_known,
      output q_value,
      output done,
      output aborted,
      output inconsistent,
      output rank,
      output bad_sample,
      output bad_output
  );

  modport report(  // ls_report
      input q_valid,
      input q_final,
      input q_index,
      input q_known,
      input q_value,
      input done,
      input aborted,
      input inconsistent,
      input rank,
      input bad_sample,
      input bad_output
  );
endinterface
