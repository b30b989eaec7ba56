// ls_win_if: one combinational read port on the capture window: the sample at rd_index comes
// back in the same cycle.
interface ls_win_if #(
    parameter int M = 4,
    parameter int L = 2
);
  import lin_solve_pkg::*;

  logic [SAMPLE_W-1:0] rd_index;
  logic [L-1:0] rd_u;
  logic [M-1:0] rd_y;

  modport reader(  // ls_eqgen or ls_cmd
      output rd_index,
      input rd_u,
      input rd_y
  );

  modport store(  // ls_capture
      input rd_index,
      output rd_u,
      output rd_y
  );
endinterface
