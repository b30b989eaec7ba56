// ls_row_if: ls_eqgen to ls_elim, one row [coefficients | right-hand side] per cycle with its
// kind and tag. There is no ready: the eliminator takes a row in every cycle it is valid.
interface ls_row_if #(
    parameter int N = 8
);
  import lin_solve_pkg::*;

  logic valid;
  logic [N-1:0] coef;  // bit j: coefficient of s_(j+1)(0)
  logic rhs;
  logic [KIND_W-1:0] kind;  // ROW_EQ, ROW_INIT, ROW_FINAL
  logic [SAMPLE_W-1:0] sample;  // EQ: sample index t; queries: 0
  logic [INDEX_W-1:0] index;  // EQ: output index i; queries: state bit j
  logic last;  // the last row of the solve

  modport gen(  // ls_eqgen
      output valid,
      output coef,
      output rhs,
      output kind,
      output sample,
      output index,
      output last
  );

  modport elim(  // ls_elim
      input valid,
      input coef,
      input rhs,
      input kind,
      input sample,
      input index,
      input last
  );
endinterface
