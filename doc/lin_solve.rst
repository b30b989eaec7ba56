=====================================================
lin_solve: state solver for GF(2) linear blocks
=====================================================

.. contents::
   :local:
   :depth: 2

Overview
========

lin_solve is a companion block of twig-seq, usable alone or beside it on the
same linear-block tap. It watches the tap of a GF(2) linear block

  s(t+1) = A s(t) + B u(t),   y(t) = C s(t) + D u(t)

with n state bits, l inputs and m outputs, captures a window of T samples
(u(t), y(t)), t = 0 .. T-1, and solves on chip, by Gauss-Jordan elimination,
for what the window tells about the block's state:

* the **initial state** s(0) (the diagnostic problem) and the **final
  state** s(T) (the homing problem), each bit by bit: a bit is either
  *determined*, with its value, or not. A state with some bits determined is
  the generalized state of the lecture "Experiments in the space of
  generalized states";
* **INCONSISTENT** when the window matches no state of the good block: a
  detected fault, with the sample and output of the first equation that
  made the system contradictory.

The method is that of the lecture "Homing and diagnostic experiments with
stationary and non-stationary linear automata" of D. V. Speransky,
*Lectures on the Theory of Experiments with Finite Automata*: every sample
gives m linear equations in s(0),

  (C A^t)_i s(0) = y_i(t) + (C q(t))_i + (D u(t))_i,  q(0) = 0,
  q(t+1) = A q(t) + B u(t),

where q(t) is the inputs' contribution to the state. Bit j of s(0) is
determined when the unit row e_j lies in the row space of the equations;
bit j of s(T) = A^T s(0) + q(T) is determined when row j of A^T does.

One clock ``clk`` (50 MHz on sky130hd), one synchronous active-low reset
``rst_n`` already synchronized by the SoC. No clock-domain crossing.

Block diagram
=============

::

                 +------------------------------------------------------------------------+
   cmd --------->| ls_cmd ==ls_cfg_if (A B C D, n m l, T)==> ls_eqgen ==ls_row_if==> ls_elim|
   busy <--------|  | | \                                       ^                     |    |
                 |  | |  `==ls_ctl_if (start, abort, done)=====>|<====================|    |
                 |  | |                                         | ls_win_if (read)    |    |
                 |  | `<=ls_win_if (READ SAMPLE)=== ls_capture =+                     |    |
                 |  |                                ^   |  [ls_window: T_MAX x (M+L)] |    |
   lin_valid --->|--|--------------------------------+   | ls_cap_if        ls_sol_if|    |
   lin_u, lin_y  |  |                                    v                           v    |
                 |  `==ls_word_if (replies)=========> ls_report <=====================+    |
                 +-------------------------------------------|----------------------------+
                                                             v
                                                            res

=================  ============  ==================  ===============================================
interface          from          to                  carries
=================  ============  ==================  ===============================================
``ls_ctl_if``      ls_cmd        all units           CAPTURE start with T, SOLVE start, ABORT
                                                     strobes; ``op_done`` back from ls_report
``ls_cfg_if``      ls_cmd        ls_eqgen,           A, B, C, D, n, m, l, window length T
                                 ls_report
``ls_win_if`` x2   ls_eqgen,     ls_capture          combinational read port on the window
                   ls_cmd
``ls_cap_if``      ls_capture    ls_cmd, ls_report   end of a capture: status, samples taken
``ls_row_if``      ls_eqgen      ls_elim             one row [coefficients | right-hand side] per
                                                     cycle with its kind and tag
``ls_sol_if``      ls_elim       ls_report           query results, done, rank, inconsistency
``ls_word_if``     ls_cmd        ls_report           reply words (error, READ, STATUS), valid/ready
=================  ============  ==================  ===============================================

``ls_word_if`` and ``res`` are valid/ready streams: valid never waits for
ready, and data holds while valid is high and ready is low. ``ls_row_if``
has no ready: ls_elim takes a row in every cycle it is valid. The other
interfaces carry one-cycle strobes and levels.

Parameters
==========

The top level checks each parameter at elaboration; a value outside its
range stops elaboration with an error.

=====================  =======  ========  =================================================
parameter              default  range     meaning
=====================  =======  ========  =================================================
``N``                  8        1..16     state bits (largest n)
``M``                  4        1..8      outputs of the block (largest m)
``L``                  2        1..8      inputs of the block (largest l)
``T_MAX``              16       1..32     window samples (largest T)
``CAPTURE_TIMEOUT``    1024     1..65535  cycles without a sample before a capture gives up
=====================  =======  ========  =================================================

Command and result fields have fixed positions, sized for the largest value
of each range; a smaller parameter only narrows what a field may legally
hold. The runtime dimensions n <= N, m <= M, l <= L are set by SET_DIM:
state columns, outputs and inputs at or beyond them are ignored (stored
matrix bits there are kept but not used).

Ports
=====

===============  ===  ======  =====================================================
port             dir  width   meaning
===============  ===  ======  =====================================================
``clk``          in   1       clock, 50 MHz
``rst_n``        in   1       synchronous reset, active low
``cmd_valid``    in   1       command word valid
``cmd_ready``    out  1       command word taken when both high
``cmd_data``     in   32      command word
``res_valid``    out  1       result word valid
``res_ready``    in   1       result word taken when both high
``res_data``     out  32      result word
``lin_valid``    in   1       tap sample valid (no ready: the block never waits)
``lin_u``        in   L       input applied to the block in this sample, bit k = u_(k+1)
``lin_y``        in   M       the block's outputs in this sample, bit i = y_(i+1)
``busy``         out  1       a CAPTURE or SOLVE is in progress (see "Command flow")
===============  ===  ======  =====================================================

Every output comes from a register; no path runs combinationally from an
input port to an output port. After reset ``cmd_ready`` is high, ``res_valid``
and ``busy`` are low.

Bit numbering: state bit j (0-based) is s_(j+1) of the lecture notation; mask
bit j of every state-indexed field is state bit j. Likewise output i is
y_(i+1), input k is u_(k+1).

Storage
=======

==================  =============  ==========================================
item                size           reset / CLEAR
==================  =============  ==========================================
A                   N x N          zero / zero
B                   N x L          zero / zero
C                   M x N          zero / zero
D                   M x L          zero / zero
n, m, l             5, 4, 4 bits   zero / zero
window              T_MAX x (L+M)  not reset, not cleared (read only below T)
window length T     6 bits         zero (no window) / kept
error count         8 bits         zero / kept
==================  =============  ==========================================

Matrix row r of A holds A[r][0..N-1]: mask bit c is A[r][c], so
s_r(t+1) includes s_c(t) when the bit is set. B row r: bit k is B[r][k].
C row i: bit c is C[i][c]. D row i: bit k is D[i][k].

The window keeps the raw tap sample, all L input and M output bits. It
belongs to the last CAPTURE that completed; a new CAPTURE discards it when
it starts, and a capture that ends in TIMEOUT or ABORTED leaves no window.
A window is kept across SOLVEs, CLEAR and SET_DIM, so one capture can be
solved again with other matrices or dimensions.

Command encoding
================

Every command is one 32-bit word. ``[31:28]`` is the opcode. Bits not listed
are reserved: the host writes 0 and lin_solve ignores them.

::

   31   28 27 26  24 23  21 20    16 15         8 7      4 3     0
  +-------+--+------+------+--------+------------+--------+-------+
  |  opc  |  |target|      |  row   |        mask / m / l / T     |
  +-------+--+------+------+--------+------------+--------+-------+

===========  ======  ===========================================  ==================================================
command      opcode  fields                                       RANGE error when
===========  ======  ===========================================  ==================================================
NOP          0x0     none
CLEAR        0x1     none
SET_DIM      0x2     n [20:16], m [11:8], l [3:0]                 n > N, m > M, l > L
WR_A         0x3     row [20:16], mask [15:0]                     row >= N, a set mask bit at or above N
WR_B         0x4     row [20:16], mask [7:0]                      row >= N, a set mask bit at or above L
WR_C         0x5     row [20:16], mask [15:0]                     row >= M, a set mask bit at or above N
WR_D         0x6     row [20:16], mask [7:0]                      row >= M, a set mask bit at or above L
CAPTURE      0x7     T [5:0]                                      T = 0, T > T_MAX
SOLVE        0x8     none
READ         0x9     target [26:24], index [20:16]                target > 5; A, B: index >= N; C, D: index >= M;
                                                                  SAMPLE: index >= window length
STATUS       0xA     none
ABORT        0xB     none
(unknown)    0xC-F                                                UNKNOWN_OP error
===========  ======  ===========================================  ==================================================

READ targets:

======  ========  ============================================
target  name      reads
======  ========  ============================================
0       A         row ``index`` of A
1       B         row ``index`` of B
2       C         row ``index`` of C
3       D         row ``index`` of D
4       SAMPLE    window sample ``index`` (0 = first captured)
5       DIM       n, m, l (index ignored)
======  ========  ============================================

What each command does:

===========  =================================================================================
command      effect
===========  =================================================================================
NOP          nothing
CLEAR        A, B, C, D, n, m and l to zero; the window is kept
SET_DIM      sets n, m, l; 0 is legal, but SOLVE needs n >= 1 and m >= 1
WR_A..WR_D   writes one matrix row; the whole row is replaced
CAPTURE      discards the window and captures the next T tap samples; one CAPTURE word at the end
SOLVE        solves the window with the current matrices and dimensions; one SOLVE group
READ         one READ word
STATUS       one STATUS word
ABORT        ends a running capture or solve, whose result then says ABORTED; otherwise nothing
===========  =================================================================================

Examples: SET_DIM n=4 m=4 l=2 is ``20040402``, WR_A row 3 = {s_4} is
``30030008``, CAPTURE 16 is ``70000010``, SOLVE is ``80000000``, READ
SAMPLE 5 is ``94050000``, READ DIM is ``95000000``, STATUS ``A0000000``,
ABORT ``B0000000``.

Result words
============

``[31:28]`` of every result word is its type. Types 0x0 and 0xA..0xF are never
sent. Bits not listed are 0.

====  ============  =====================================================
type  word          sent
====  ============  =====================================================
0x1   HEADER        first word of a SOLVE group
0x2   INIT_MASK     s(0) determined bits (second word of the group)
0x3   INIT_VALUE    s(0) values (third)
0x4   FINAL_MASK    s(T) determined bits (fourth)
0x5   FINAL_VALUE   s(T) values (fifth, last of the group)
0x6   CAPTURE       end of a capture
0x7   READ          answer to READ
0x8   STATUS        answer to STATUS
0x9   ERROR         a rejected command
====  ============  =====================================================

A 32-bit word cannot hold a type, a 16-bit mask and a 16-bit value, so each
state takes two words, mask and value. A SOLVE therefore always answers with
exactly five words, HEADER, INIT_MASK, INIT_VALUE, FINAL_MASK, FINAL_VALUE,
in this order and back to back on res (no other word between them).

HEADER::

   31  28 27 25 24  20 19    14 13     9 8   6 5     0
  +------+-----+------+--------+--------+-----+-------+
  | 0x1  | st  | rank |   T    | sample | out |   0   |
  +------+-----+------+--------+--------+-----+-------+

=======  ========================================================================
field    meaning
=======  ========================================================================
st       UNIQUE, PARTIAL, INCONSISTENT or ABORTED (status codes below)
rank     UNIQUE, PARTIAL: rank of the T*m equations (0..n). INCONSISTENT: rank of
         the equations before the first inconsistent one. ABORTED: 0
T        the window length solved (1..T_MAX)
sample   INCONSISTENT: sample index t of the first inconsistent equation; else 0
out      INCONSISTENT: its output index i (0 = y_1); else 0
=======  ========================================================================

State words (INIT_MASK, INIT_VALUE, FINAL_MASK, FINAL_VALUE)::

   31  28 27              16 15                0
  +------+------------------+-------------------+
  | type |        0         |       bits        |
  +------+------------------+-------------------+

Bit j of a MASK word is 1 when state bit j is determined; bit j of the
VALUE word is its value when determined and 0 when not. Bits at or above n
are 0. With status INCONSISTENT or ABORTED all four state words carry 0.
UNIQUE means INIT_MASK has all n bits set (equivalently rank = n); then
FINAL_MASK has all n bits set too. PARTIAL means it has not. A final state
can be fully determined with PARTIAL (for example when A is singular).

CAPTURE word::

   31  28 27 25 24 22 21   16 15         6 5     0
  +------+-----+-----+-------+------------+-------+
  | 0x6  | st  |  0  | taken |     0      |   T   |
  +------+-----+-----+-------+------------+-------+

``st`` is CAPTURED, TIMEOUT or ABORTED; ``taken`` the samples stored
(= T for CAPTURED); ``T`` the length the CAPTURE asked for.

READ word::

   31  28 27 26  24 23 21 20   16 15                0
  +------+--+------+-----+-------+-------------------+
  | 0x7  |0 |target|  0  | index |       data        |
  +------+--+------+-----+-------+-------------------+

``target`` and ``index`` repeat the command's (index 0 for DIM). Data:

========  =================================================================
target    data [15:0]
========  =================================================================
A, C      the row, bits at or above N read 0
B, D      the row in [7:0], bits at or above L read 0
SAMPLE    u in [15:8], y in [7:0]; bits at or above L (u) and M (y) read 0
DIM       n in [12:8], m in [7:4], l in [3:0]
========  =================================================================

Matrix rows read back as written, whatever n, m and l are.

STATUS word::

   31  28 27 26 25    20 19                 8 7        0
  +------+-----+--------+--------------------+----------+
  | 0x8  | op  | winlen |         0          |  errors  |
  +------+-----+--------+--------------------+----------+

``op``: 0 idle, 1 capture, 2 solve (what ``busy`` reflects, see "Command
flow"). ``winlen``: window length, 0 when there is no window. ``errors``:
rejected commands since reset, saturating at 255.

ERROR word::

   31  28 27  24 23  20 19                    0
  +------+------+------+-----------------------+
  | 0x9  |reason| opc  |           0           |
  +------+------+------+-----------------------+

Code tables
-----------

======  =============  =========================  ==================================================
status  name           in                         meaning
======  =============  =========================  ==================================================
0       UNIQUE         HEADER                     s(0) fully determined
1       PARTIAL        HEADER                     consistent, s(0) not fully determined
2       INCONSISTENT   HEADER                     the window matches no state of the good block
3       ABORTED        HEADER, CAPTURE            ended by ABORT
4       TIMEOUT        CAPTURE                    CAPTURE_TIMEOUT cycles without a sample
5       CAPTURED       CAPTURE                    T samples stored, the window is valid
======  =============  =========================  ==================================================

A SOLVE needs a complete window, so no HEADER carries TIMEOUT or CAPTURED;
a capture's TIMEOUT is reported by its CAPTURE word.

======  =============  ===============================================================
reason  error          command
======  =============  ===============================================================
1       UNKNOWN_OP     opcode 0xC..0xF
2       RANGE          a field outside its range (command table)
3       BUSY           CLEAR, SET_DIM, WR_A..WR_D, CAPTURE or SOLVE while ``busy``
4       NO_DIM         SOLVE with n = 0 or m = 0
5       NO_WINDOW      SOLVE with no window (window length 0)
======  =============  ===============================================================

Checks are made in this order and the first that fails names the reason:
UNKNOWN_OP, RANGE, BUSY, NO_DIM, NO_WINDOW. ``opc`` is the rejected word's
opcode [31:28].

Error policy
============

=====================================================  ============================================  ========================
bad input                                              result                                        running operation
=====================================================  ============================================  ========================
unknown opcode                                         ERROR UNKNOWN_OP, command dropped             not affected
field out of range                                     ERROR RANGE, command dropped                  not affected
matrix write, CLEAR or SET_DIM while ``busy``          ERROR BUSY, nothing written                   not affected
CAPTURE or SOLVE while ``busy``                        ERROR BUSY                                    not affected
SOLVE with n = 0 or m = 0                              ERROR NO_DIM                                  stays idle
SOLVE with no complete capture                         ERROR NO_WINDOW                               stays idle
no sample for CAPTURE_TIMEOUT cycles                   CAPTURE word TIMEOUT, no window               back to idle
equations contradict each other                        SOLVE group INCONSISTENT                      back to idle
ABORT during a capture                                 CAPTURE word ABORTED, no window               back to idle
ABORT during a solve                                   SOLVE group ABORTED, window kept              back to idle
ABORT with nothing to end                              nothing (no word)                             not affected
=====================================================  ============================================  ========================

Writes while busy are **rejected, not stalled**, decided once for every
configuration command: a stalled write would hold up the cmd stream, and
with it the ABORT or STATUS the host may need behind it. The matrices and
dimensions are therefore constant from the start of a SOLVE to its last
word, and a window is never changed under a solve. Every rejected command
gives exactly one ERROR word and has no other effect (apart from the error
count). READ, STATUS, NOP and ABORT are accepted at any time.

Command flow
============

Cycle n is the clock period ending in the n-th rising edge; a word is
*taken* in the cycle where its valid and ready are both high, and a word is
*valid on res* from the first cycle ``res_valid`` is high with it on
``res_data``.

ls_cmd takes at most one word per cycle. ``cmd_ready`` is registered:

* a command that produces a reply (ERROR, READ, STATUS) taken in cycle e
  holds ``cmd_ready`` low from cycle e+1 until ls_report has taken the
  reply; with res free the reply is taken in e+1, valid on res in e+2, and
  ``cmd_ready`` is high again in e+2;
* every other command, accepted, leaves ``cmd_ready`` high, so writes,
  CAPTURE, SOLVE, ABORT and NOP run at one word per cycle.

A command's effect on the registers of ls_cmd (matrices, dimensions,
window length cleared by CAPTURE, the operation state) is in place at the
end of the cycle it is taken, so a READ or STATUS right behind it shows it.
A CAPTURE, SOLVE or ABORT taken in cycle e drives its strobe on ``ls_ctl_if``
in cycle e+1; the units act at the end of e+1.

**busy.** An operation (CAPTURE or SOLVE) taken in cycle e makes ``busy``
high from cycle e+1. It stays high until its last result word is taken on
res: the CAPTURE word, or the FINAL_VALUE word of the group. If that word
is taken in cycle f, ``busy`` is low from cycle f+1, and a command taken in
cycle f is still checked as busy. STATUS ``op`` is the same state.

Result order: when a reply of ls_cmd and a word of the running operation
both wait for res, the operation's word goes first. Words of one source
keep their order.

Units
=====

ls_cmd
------

The command decoder: range and state checks, ERROR words, the A, B, C, D
registers, the dimensions, the window length and the operation state
(idle / capture / solve). It builds READ and STATUS words from its own
registers and, for READ SAMPLE, from the window's second read port, in the
cycle the command is taken. The window length is cleared when a CAPTURE is
taken and set to T in the cycle the capture's end strobe ``ls_cap_if.done``
arrives with CAPTURED (cycle k+1 below), so it reads T from cycle k+2.

ls_capture
----------

The window buffer, T_MAX samples of {u, y} in flops behind the wrapper
``ls_window`` (one write port, two combinational read ports). A CAPTURE T
taken in cycle c drives ``cap_start`` in cycle c+1; the capture runs from
cycle c+2. In each capture cycle:

1. an ABORT strobe in this cycle ends the capture (ABORTED); a sample in
   this cycle is not stored;
2. else, with ``lin_valid`` high, the sample is stored at index ``taken``
   (0 first), ``taken`` counts up and the gap count restarts; the T-th sample
   ends the capture (CAPTURED);
3. else the gap count goes up; reaching CAPTURE_TIMEOUT ends the capture
   (TIMEOUT).

So a capture that has seen CAPTURE_TIMEOUT-1 cycles without a sample still
takes a sample in the next cycle; CAPTURE_TIMEOUT such cycles in a row end
it. The first gap can start in cycle c+2. The tap is never stalled, and with
``lin_valid`` high in every cycle T samples are stored in T cycles
(c+2 .. c+T+1). If the capture ends at the end of cycle k, ``ls_cap_if.done``
is high in cycle k+1 and the CAPTURE word is valid on res in cycle k+2
(res free). A sample after the end is ignored.

ls_eqgen
--------

Walks the window. It keeps W = A^t (N x N) and q(t) (N), both restricted to
n, l: matrix bits at rows or columns >= n, inputs >= l and outputs >= m are
used as 0. Started by ``solve_start`` (cycle c+1 for a SOLVE taken in c), it
loads W = I_n and q = 0 and emits one registered row per cycle on
``ls_row_if``, the first valid in cycle c+3:

1. equations, for t = 0 .. T-1, and within a sample for i = 0 .. m-1
   (sample order, then output order): coefficients (C_i W(t)), right-hand
   side y_i(t) + C_i q(t) + D_i u(t), kind EQ, tag (t, i). After the row of
   output m-1 of sample t it advances W <- A W and q <- A q + B u(t);
2. initial-state queries, for j = 0 .. n-1: coefficients e_j, right-hand
   side 0, kind INIT, tag (0, j);
3. final-state queries, for j = 0 .. n-1: coefficients row j of A^T,
   right-hand side q_j(T), kind FINAL, tag (0, j). The last is marked
   ``last``.

That is R = T*m + 2n rows in R consecutive cycles, c+3 .. c+R+2.
An ABORT strobe stops it at its edge (no row is valid after it).

``ls_row_if`` (parameter N):

============  ======  ======================================================
signal        width   meaning
============  ======  ======================================================
``valid``     1       a row in this cycle (ls_elim always takes it)
``coef``      N       coefficient bits over s(0), bit j for s_(j+1); 0 at >= n
``rhs``       1       right-hand side
``kind``      2       0 EQ, 1 INIT, 2 FINAL
``sample``    5       EQ: sample index t; queries: 0
``index``     4       EQ: output index i; queries: state bit j
``last``      1       the last row of the solve
============  ======  ======================================================

ls_elim
-------

The online Gauss-Jordan eliminator: N pivot rows of N+1 bits (coefficients
and right-hand side), slot c holding the pivot whose leading column is c.
The pivots are kept in reduced row-echelon form: pivot c is 1 in column c, 0
in every column below c and 0 in every other pivot's column. Each cycle
with a valid row x:

1. **reduce**: x' = x XOR (the pivots c with x[c] = 1), all at once; this
   is exact because no pivot has a 1 in another pivot's column. x' is 0 in
   every pivot column;
2. for an **EQ** row: if x' has a coefficient bit set, its lowest set column
   f (priority encoder) becomes a pivot: slot f is loaded with x' and x' is
   XORed into every other pivot that has a 1 in column f, in the same
   cycle; rank + 1. If x' is [0 | 1] the system is **inconsistent**: the
   row's tag is kept and the eliminator freezes (no further insert, no query
   result) until the solve ends. [0 | 0] is redundant and changes nothing;
3. for a **query** row (INIT or FINAL): x' is never inserted; the bit is
   determined when x' has no coefficient bit set, and its value is then the
   right-hand side of x'.

``solve_start`` clears all pivots and the rank. ``ls_sol_if`` (registered
outputs; a row valid in cycle k gives its result in cycle k+1):

================  ======  ==================================================
signal            width   meaning
================  ======  ==================================================
``q_valid``       1       a query result in this cycle (none once frozen)
``q_final``       1       0: INIT query, 1: FINAL query
``q_index``       4       state bit j
``q_known``       1       determined
``q_value``       1       value when determined, else 0
``done``          1       one-cycle strobe: the solve has ended
``aborted``       1       ended by ABORT
``inconsistent``  1       an inconsistent equation was found
``rank``          5       pivots held
``bad_sample``    5       tag of the first inconsistent equation, else 0
``bad_output``    3
================  ======  ==================================================

``rank`` is a live register: the number of pivots held, 0 from the cycle
after ``solve_start``, one more from the cycle after each inserted row.
``done`` comes in the cycle after the ``last`` row (c+R+3), together with
that row's query result, or in the cycle after an ABORT strobe that finds
the eliminator running (an ABORT strobe in the ``last`` row's cycle wins:
that row gives no result and ``done`` says aborted). ``aborted``,
``inconsistent``, ``rank`` and the bad tag are held from ``done`` until the
next ``solve_start``; after an abort ``rank``, ``inconsistent`` and the bad
tag are 0.

ls_report
---------

Drives ``res_valid`` and ``res_data`` from a one-word output register that is
refilled in the cycle its word is taken, so words go out back to back. It
collects the query results into the four state words (cleared at
``solve_start``) and, on ``ls_elim`` ``done``, sends the group; on
``ls_cap_if.done`` it sends the CAPTURE word. It tells ls_cmd ``op_done`` in
the cycle the operation's last word is taken. Replies of ls_cmd go out when
no operation word waits.

HEADER status: ABORTED if aborted, else INCONSISTENT if inconsistent, else
UNIQUE if rank = n, else PARTIAL.

Unit interfaces
===============

The unit benches of ls_cmd, ls_capture, ls_eqgen, ls_elim and ls_report drive these interfaces,
so their names are part of this specification. Strobes are high for one cycle.

=================================================  ===========================================
module                                             ports (in order)
=================================================  ===========================================
``ls_cmd #(N, M, L, T_MAX)``                       clk, rst_n, cmd_valid, cmd_ready, cmd_data,
                                                   busy, ctl (ls_ctl_if.cmd), cfg
                                                   (ls_cfg_if.cmd), cap (ls_cap_if.cmd), win
                                                   (ls_win_if.reader), rep (ls_word_if.src)
``ls_capture #(M, L, T_MAX, CAPTURE_TIMEOUT)``     clk, rst_n, lin_valid, lin_u, lin_y, ctl
                                                   (ls_ctl_if.capture), cap
                                                   (ls_cap_if.capture), gen_rd
                                                   (ls_win_if.store), cmd_rd (ls_win_if.store)
``ls_eqgen #(N, M, L, T_MAX)``                     clk, rst_n, ctl (ls_ctl_if.eqgen), cfg
                                                   (ls_cfg_if.eqgen), win (ls_win_if.reader),
                                                   row (ls_row_if.gen)
``ls_elim #(N)``                                   clk, rst_n, ctl (ls_ctl_if.elim), row
                                                   (ls_row_if.elim), sol (ls_sol_if.elim)
``ls_report #(N)``                                 clk, rst_n, res_valid, res_ready, res_data,
                                                   ctl (ls_ctl_if.report), cfg
                                                   (ls_cfg_if.report), cap (ls_cap_if.report),
                                                   sol (ls_sol_if.report), rep
                                                   (ls_word_if.dst)
=================================================  ===========================================

``ls_ctl_if`` (no parameters; modports cmd, capture, eqgen, elim, report):

===============  ======  ================  ========================================
signal           width   driven by         meaning
===============  ======  ================  ========================================
``cap_start``    1       ls_cmd            strobe: start a capture of ``cap_len``
``cap_len``      6       ls_cmd            T, held from ``cap_start`` on
``solve_start``  1       ls_cmd            strobe: start a solve
``op_abort``     1       ls_cmd            strobe: ABORT
``op_done``      1       ls_report         the operation's last word is taken on res
===============  ======  ================  ========================================

``ls_cfg_if #(N, M, L)`` (modports cmd, eqgen, report), levels from ls_cmd
registers, constant while ``busy``:

=============  ===================  ==========================================
signal         type                 meaning
=============  ===================  ==========================================
``a_rows``     [N-1:0][N-1:0]       ``a_rows[r][c]`` = A[r][c]
``b_rows``     [N-1:0][L-1:0]       ``b_rows[r][k]`` = B[r][k]
``c_rows``     [M-1:0][N-1:0]       ``c_rows[i][c]`` = C[i][c]
``d_rows``     [M-1:0][L-1:0]       ``d_rows[i][k]`` = D[i][k]
``dim_n``      [4:0]                n
``dim_m``      [3:0]                m
``dim_l``      [3:0]                l
``win_len``    [5:0]                window length T, 0 = no window
=============  ===================  ==========================================

``ls_win_if #(M, L)`` (modports reader, store): ``rd_index`` [4:0] from the
reader; ``rd_u`` [L-1:0] and ``rd_y`` [M-1:0] back in the same cycle
(combinational read of sample ``rd_index``).

``ls_cap_if`` (modports capture, cmd, report), from ls_capture: ``done``
(strobe, cycle k+1), ``status`` [2:0] (CAPTURED, TIMEOUT or ABORTED),
``taken`` [5:0], ``length`` [5:0] (the T asked for); the three fields are held
from ``done`` until the next ``cap_start``.

``ls_row_if #(N)`` (modports gen, elim) and ``ls_sol_if`` (no parameters;
modports elim, report) are given with ls_eqgen and ls_elim above.
``ls_word_if`` (modports src, dst): ``valid``, ``ready``, ``data`` [31:0].

Timing
======

Capture of T = 3 with samples every cycle (c = cycle the CAPTURE word is
taken)::

  cycle          |  c  | c+1 | c+2 | c+3 | c+4 | c+5 | c+6 | c+7 |
  cmd taken      |CAPT |
  cap_start      |     |‾‾‾‾‾|
  busy           |_____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\_____|   (CAPTURE word taken in c+6)
  lin_valid      |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  stored as      |  -  |  -  |  0  |  1  |  2  |  -  |  -  |
  cap.done       |                             |‾‾‾‾‾|
  res_valid      |                                   |‾‾‾‾‾|          CAPTURE word (st CAPTURED)
  winlen         |  0  |  0  |  0  |  0  |  0  |  0  |  3  |  3  |

The sample in cycle c+1 is not part of the window. The capture ends at the
end of cycle k = c+T+1; the CAPTURE word is valid in k+2 = c+T+3.

Capture timeout, CAPTURE_TIMEOUT = G, last sample in cycle s (or the
capture started in cycle s+1 = c+2 with no sample yet)::

  cycle          |  s  | s+1 | ... | s+G-1 | s+G | s+G+1 | s+G+2 |
  lin_valid (a)  |‾‾‾‾‾|_________________________/‾‾‾‾‾|                  sample at s+G: taken
  lin_valid (b)  |‾‾‾‾‾|________________________________________          no sample: TIMEOUT
  cap.done (b)   |                                   |‾‾‾‾‾‾‾|
  res_valid (b)  |                                           |‾‾‾‾‾‾     CAPTURE word (st TIMEOUT)

Solve, R = T*m + 2n rows, res always ready (c = cycle the SOLVE word is
taken)::

  cycle        |  c  | c+1 | c+2 | c+3 | c+4 | ... | c+R+2 | c+R+3 | c+R+4 | ... | c+R+8 |
  cmd taken    |SOLVE|
  solve_start  |     |‾‾‾‾‾|
  row valid    |                 |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|                                rows 0 .. R-1
  row          |                 | r0  | r1  | ... |  rR-1 |
  sol.done     |                                         |‾‾‾‾‾‾‾|
  res_valid    |                                                 |‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾|
  res_data     |                                                 |  HDR  | IM..FM|  FV   |
  busy         |_____/‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾‾\____

**Latency.** The HEADER of a SOLVE taken in cycle c is valid on res in cycle
c + T*m + 2n + 4, every status alike (INCONSISTENT does not end the row
walk early), when res's output register is free then: within the target of
T*m + 2n + 8 cycles. The five words are valid in cycles c+R+4 .. c+R+8 with
``res_ready`` high, the last taken in c+R+8, and ``busy`` is low from c+R+9.

ABORT of a solve: an ABORT taken in cycle a with a+1 <= c+R+2 (its strobe
in or before the last row's cycle) aborts it; ``done`` (aborted) is high in
a+2 and the ABORTED HEADER is valid in a+3. An ABORT taken later finds no
running eliminator and has no effect on the group. Likewise a capture is
aborted by an ABORT taken in cycle a with a+1 <= k, where k would be the
cycle of its last sample or timeout; the ABORTED CAPTURE word is valid in
a+3.

Reply (READ, STATUS or ERROR) taken in cycle e, res free::

  cycle      |  e  | e+1 | e+2 | e+3 |
  cmd taken  |READ |
  cmd_ready  |‾‾‾‾‾|_____/‾‾‾‾‾‾‾‾‾‾‾|
  res_valid  |___________/‾‾‾‾‾\_____|

Example: the lecture's linear block
===================================

The lecture "Linear automata essentially without information loss" has
n = m = 4, l = 2, A = I4, B rows (1,0), (0,0), (1,1), (0,1), C rows
(0,1,0,0), (0,0,0,1), (0,0,0,0), (0,1,0,0), D rows (1,0), (0,0), (0,0),
(0,0). C has rank 2, so s_2 and s_4 (bits 1 and 3) of s(0) are determined
and s_1, s_3 are not; with A = I the final state has the same determined
bits. Started from s(0) = (0,1,0,1) with u(0) = (1,0), u(1) = (0,0):
samples ``lin_u, lin_y`` = (1, 0xA), (0, 0xB), and s(2) = (1,1,1,1).

===================  ===================================================
words                meaning
===================  ===================================================
``20040402``         SET_DIM n=4 m=4 l=2
``30000001`` ..      WR_A rows 0..3: 1, 2, 4, 8 (A = I)
``30030008``
``40000001``,        WR_B rows 0..3: 1, 0, 3, 2
``40010000``,
``40020003``,
``40030002``
``50000002``,        WR_C rows 0..3: 2, 8, 0, 2
``50010008``,
``50020000``,
``50030002``
``60000001``,        WR_D rows 0..3: 1, 0, 0, 0
``60010000``,
``60020000``,
``60030000``
``70000002``         CAPTURE 2, answered ``6A020002`` (CAPTURED, taken 2, T 2)
``80000000``         SOLVE, answered:
``12208000``         HEADER PARTIAL, rank 2, T 2
``2000000A``         INIT_MASK {s_2, s_4}
``3000000A``         INIT_VALUE s_2 = s_4 = 1
``4000000A``         FINAL_MASK {s_2, s_4}
``5000000A``         FINAL_VALUE s_2 = s_4 = 1
===================  ===================================================

Invariants
==========

The bound checkers (``tb/lin_solve/chk``) assert, within the simulator's
limits on SVA:

* valid/ready on cmd, res and ``ls_word_if``: valid held until taken, data
  stable while held; no X on any valid;
* the tap is never stalled: while a capture runs, every cycle with
  ``lin_valid`` stores exactly one sample, at the next index, until the
  capture ends; no sample is stored outside a capture;
* ls_elim's pivots are in reduced row-echelon form after every cycle:
  pivot c has bit c set, no bit below c, no bit in another pivot's column,
  no coefficient bit at or above n; the rank equals the number of pivots
  and never exceeds n;
* ls_eqgen emits exactly T*m + 2n rows per solve not aborted, in the order
  above, the last one marked;
* one result group per SOLVE: every accepted SOLVE gives exactly one
  HEADER followed by INIT_MASK, INIT_VALUE, FINAL_MASK, FINAL_VALUE with no
  word between them, and every accepted CAPTURE exactly one CAPTURE word;
  no operation word without an operation; UNIQUE if and only if INIT_MASK
  is full;
* every rejected command gives exactly one ERROR word;
* ``busy`` equals the operation state; legal encodings of every state
  register.

SymbiYosys proves the key control properties of three units (``make
formal``, one job per ``formal/ls_<unit>.sby``). Each formal checker in
``formal/`` states its properties as one-expression assertions on the unit
alone, in an environment that leaves every input free within what the
neighbouring units guarantee, and each property has a concurrent SVA twin in
the unit's bound checker in ``tb/lin_solve/chk``, run in every simulation:

=========  ======================================================================
job        properties
=========  ======================================================================
ls_elim    for any row stream and any solve_start and ABORT strobes: every
           valid pivot c is 1 in column c, 0 in every other valid pivot's
           column and 0 below c, and a free slot holds 0; the rank equals the
           number of valid pivots (after an ABORT, which reports rank 0, until
           the next solve_start); a row reduced by the pivots is 0 in every
           valid pivot column
ls_cmd     for any command stream, any back-pressure on the reply stream and
           any end of capture: a command owes exactly one reply word when it
           is rejected or is a READ or STATUS, and none otherwise, decoded from
           the command table and the code tables above; the owed word is
           offered from the cycle after the command is taken until it is
           taken, no command is taken while a word is owed or held, no command
           gives a second word or a word it does not owe, and the word is of
           the owed type (an ERROR word names the first failing check and the
           opcode)
ls_report  for any back-pressure on res, any reply stream and any query and end
           fields, one operation at a time: each group starts with its HEADER
           and its four state words follow back to back and in order; a word
           on res that is not taken stays, unchanged; no HEADER or CAPTURE word
           without its end strobe, no reply twice or changed, no reply taken
           over one still owed, and nothing owed waits while res is empty (no
           word dropped); ``op_done`` exactly with the operation's last word
=========  ======================================================================

All three are proved unbounded at the default parameters and at the widest
(N = 16, M = 8, L = 8, T_MAX = 32; ls_elim and ls_report depend on N only),
each job with one task per set: ls_cmd and ls_report by abc pdr at both,
ls_elim by abc pdr at N = 8 and by k-induction at N = 16 (smtbmc, yices,
depth 2), where abc pdr had not decided the rank property after ten minutes;
the properties together are inductive, as a reduced row always leads in a
free column. No property is proved only at reduced parameters.

ls_report's environment assumes one operation at a time (no end strobe while
the previous operation's words are owed, never both strobes at once), as
ls_cmd starts no operation while busy; ls_report's bound checker asserts it
in every simulation. The ls_cmd proof shows that the owed word is offered
and held; that it is then taken depends on ls_report, whose proof shows that
nothing waits while res is empty.

Clock and constraints
=====================

lin_solve is timed at 50 MHz (20 ns) at the slow corner (ss, 100 C,
1.60 V) and the fast corner (ff, -40 C, 1.95 V) of sky130hd.
``syn/lin_solve/lin_solve.sdc`` holds twig_seq's production constraint set,
with lin_solve's own clock tree in the virtual clock's latency:

==========================  ==================  ==========================================
constraint                  value               why
==========================  ==================  ==========================================
clock                       20 ns (other        the release clock
                            periods by
                            CLOCK_PERIOD_NS)
setup / hold uncertainty    3 % of the period,  jitter and on-chip variation the flow's
                            0.1 ns              corner analysis does not model
clock transition            0.15 ns             edge rate before the clock tree exists
input delay, latest         20 % of the period  the SoC's share of each I/O cycle (setup)
input delay, earliest       0 ns                an SoC flop may change an input as soon
                                                as its clock edge arrives (hold)
output delay, setup         20 % of the period  the SoC's share of each I/O cycle
output delay, hold          0 ns                each output may feed an SoC flop
                                                directly; its hold time is within the
                                                hold uncertainty
virtual I/O clock           source latency      the SoC's flops hang on a tree as deep as
                            early 0.4 ns,       ours, whose insertion is 1.07 to 1.13 ns
                            late 1.2 ns         at the slow corner and 0.43 to 0.46 ns at
                                                the fast one (routed, 50 MHz): no I/O
                                                path gains the on-chip tree's delay as
                                                credit at either corner
driving cell, load          sky130_fd_sc_hd     an SoC buffer drives each input; about
                            buf_2; 0.02 pF      four gate inputs and wire on each output
==========================  ==================  ==========================================

The early latency times the launch of an input and the capture of an output
for hold, and the capture of an output for setup; the late latency times the
launch of an input for setup and the capture of an output for hold. Both
corners are analysed with the whole span. The flow repairs hold at both
corners against the minimum figures (``syn/lin_solve/config.mk``,
HOLD_SLACK_MARGIN 0.05 ns). No timing exception is set.

Synthesis check
===============

``make ls_syn`` (outside CI) takes lin_solve at N = 16, M = 8, L = 8,
T_MAX = 32 through the stock OpenROAD flow on sky130hd up to floorplan
(``syn/lin_solve/config.mk``, 50 MHz with 4 ns input and output delays on
every port) and reports the pre-route setup slack. Run on this RTL:

===================================  ==============================================
item                                 figure
===================================  ==============================================
cells after synthesis                22,040 (160,533 um^2 at 40 % utilization)
worst setup slack, slow corner       +6.52 ns (cmd_data input to a B-row register)
worst setup slack, fast corner       +13.08 ns
ls_elim reduce-and-insert            8.21 ns from the row register to a pivot bit,
                                     slack +11.49 ns at the slow corner
===================================  ==============================================

The one-cycle reduce-and-insert therefore fits the 20 ns period with room and
is not pipelined. These are floorplan figures with wire-load estimates, no
placement or routing; placement, routing, hold timing and the netlist
simulation have not been run for lin_solve.
