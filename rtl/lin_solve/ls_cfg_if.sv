// ls_cfg_if: the matrices, runtime dimensions and window length held in ls_cmd registers. They
// are constant while an operation runs, because ls_cmd rejects every write while busy.
interface ls_cfg_if #(
    parameter int N = 8,
    parameter int M = 4,
    parameter int L = 2
);
  import lin_solve_pkg::*;

  logic [N-1:0][N-1:0] a_rows;  // a_rows[r][c] = A[r][c]
  logic [N-1:0][L-1:0] b_rows;  // b_rows[r][k] = B[r][k]
  logic [M-1:0][N-1:0] c_rows;  // c_rows[i][c] = C[i][c]
  logic [M-1:0][L-1:0] d_rows;  // d_rows[i][k] = D[i][k]
  logic [DIM_N_W-1:0] dim_n;
  logic [DIM_M_W-1:0] dim_m;
  logic [DIM_L_W-1:0] dim_l;
  logic [LEN_W-1:0] win_len;  // 0: no window

  modport cmd(  // ls_cmd registers
      output a_rows,
      output b_rows,
      output c_rows,
      output d_rows,
      output dim_n,
      output dim_m,
      output dim_l,
      output win_len
  );

  modport eqgen(  // ls_eqgen
      input a_rows,
      input b_rows,
      input c_rows,
      input d_rows,
      input dim_n,
      input dim_m,
      input dim_l,
      input win_len
  );

  modport report(  // ls_report: header fields
      input dim_n,
      input win_len
  );
endinterface
