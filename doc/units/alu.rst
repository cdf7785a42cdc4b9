skd_alu fixed-point sequencer
=============================

``skd_alu`` runs the per-epoch statistics, ensemble and servo math. It issues
one micro-op per cycle, in order, from a ROM microprogram, and it reaches the
state of the other units through the load/store port ``m_ls_*``. The program
starts at ROM address 0 on every ``program_start`` pulse and runs until it
issues ``end``.

We chose assembler-checked scheduling over an interlock. The hardware never
stalls, so every operation has a fixed latency and the assembler refuses a
program that reads a result too early or lets two writes of one register land
out of order.

Datapath
--------

- Register file of 64 registers, 64 bits each. ``r0`` always reads zero and
  ignores writes. The other registers are not reset, so a program must write
  a register before it reads it in the same run. Values do not carry from one
  run to the next by contract, and persistent state lives in the units'
  load/store windows.
- One carry flag ``C``, written only by ``addc``, ``adc``, ``subc`` and ``sbc``.
- Five sticky saturation flags, one per cause (see Saturation).
- A return stack of 4 entries for ``call`` and ``ret``.

Pipeline and latencies
----------------------

An instruction is decoded and reads its registers in the issue cycle D, then
passes through the execute stages E1 to E4. Adds, logic, compares, shifts and
bit counts have their result at the end of E2. Multiplies and loads have it at
the end of E4 and use a second write port. Each port holds its result in a
write-back register for one cycle before the register file takes it, and a read
in that cycle is served from the write-back register. The latencies below
include this. A conditional branch tests its register for zero in D and
resolves in E1.

============================== ======== =========================================
class                          latency  stages
============================== ======== =========================================
A (add, logic, shift, compare) 3        D addend and its inversion, E1 low 32
                                        bits with the carry in, high 32 bits
                                        without and with a carry in, logic and
                                        shifts, E2 carry select, overflow,
                                        compares, bit counts and result
M (``mul``, ``mulsl``)         5        D operand halves, E1 four Booth products
                                        as carry-save pairs, E2 compression to
                                        two rows, E3 64-bit add, E4 post-shift
                                        and saturation
L (``ld``)                     5        E1 address, E2 ``m_ls_rd``, E4 data
carry flag ``C``               3        as class A
============================== ======== =========================================

Latency L means that an instruction issued in slot j writes a result that an
instruction issued in slot i can read when i >= j + L. Slots count issue
cycles, so ``nop`` fills them and the bubbles of a taken branch count too.

The assembler checks these rules on every path through the program:

- A register or ``C`` is read no earlier than its latency allows.
- A write to a register must land strictly after every earlier pending write
  of the same register (a class A write issued within two slots after a class
  M or L write of the same register is refused).
- At ``call``, ``ret`` and ``end`` no write may still be pending once the
  transfer's own cycles have passed. A routine therefore starts and returns
  with every result in place.
- Calls nest at most 4 deep, and the call graph has no cycle.
- A register or ``C`` that a routine writes, itself or through the routines
  it calls, must not be read after a call of that routine until it is
  written again, unless the routine declares it as a result. A read by a
  routine called later counts. A routine must write every result it
  declares.

A routine's results are declared with ``.results name, register, ...``,
for example ``.results recip, r1, r2``.

Control flow costs:

=============================== =======================================
instruction                     issue cycles
=============================== =======================================
anything not listed             1
``br``, ``call``, ``ret``       2 (resolved in D, one bubble)
conditional branch, not taken   1
conditional branch, taken       3 (resolved in E1, two bubbles)
``end``                         1, then fetch stops
=============================== =======================================

Multiplier
----------

The multiplier builds the 64-bit product from four products of 17-bit parts.
A part is a 16-bit half of an operand, extended by the operand's sign bit, or
by zero when the operand is unsigned. The top product is the one of the two
upper halves, a[31:16] x b[31:16].

===== =====================================================================
stage work
===== =====================================================================
E1    each product as nine radix-4 Booth rows, compressed by 3:2 compressors
      in four levels to a carry-save pair of 34 bits (32 bits for the top
      product)
E2    the four pairs at their places in the word, the bias row and the +1 of
      the top product's top digit, compressed in four levels to two rows
E3    the low 32 bits added, and the high 32 bits added without and with a
      carry in, each as a carry-select adder of 8-bit blocks, and the low
      carry picks the high sum
E4    the post-shift, and the saturation test on the top k+1 bits of the
      product
===== =====================================================================

Notes on the trees:

- Every product except the top one takes an unsigned half as its Booth
  multiplier, so its top digit is never negative. The top product's top
  digit can be, and its +1 is added in E2 at bit 48, where the column has
  room, because in the E1 tree it would need a fifth level.
- Each Booth row enters the tree with its sign bit inverted, as an unsigned
  number, and owes 2^(17+2i) for row i. These constants are summed over the
  rows and the four products into one bias row, which E2 adds.
- Every row of an E1 tree is then non-negative, and the rows sum to the
  product plus the constants they owe, which is below 2^34. No row can exceed
  that sum, so the 34-bit pair is exact and needs no sign extension. The
  top product is needed only modulo 2^32.
- No stage adds more than two operands with ``+``, so the synthesis keeps the
  trees as carry-save logic and builds only the block adders of E3 as adders.

Instruction set
---------------

All operations are on 64-bit two's-complement values unless stated. ``imm``
is a 32-bit immediate, sign-extended to 64 bits. ``k`` is a 6-bit constant.
Results wrap modulo 2^64 unless the operation saturates.

Class A:

===================== ================================================== ========
instruction           operation                                          flags
===================== ================================================== ========
``add rd, ra, rb``    rd = ra + rb
``sub rd, ra, rb``    rd = ra - rb
``adds rd, ra, rb``   rd = sat(ra + rb), signed                          ADD
``subs rd, ra, rb``   rd = sat(ra - rb), signed                          SUB
``addc rd, ra, rb``   rd = ra + rb, C = unsigned carry out
``adc rd, ra, rb``    rd = ra + rb + C, C = unsigned carry out
``subc rd, ra, rb``   rd = ra - rb, C = unsigned borrow (ra < rb)
``sbc rd, ra, rb``    rd = ra - rb - C, C = unsigned borrow
``addi rd, ra, imm``  rd = ra + imm
``and rd, ra, rb``    bitwise (also ``or``, ``xor``)
``andi rd, ra, imm``  bitwise with imm (also ``ori``, ``xori``)
``lih rd, ra, imm``   rd = {imm[31:0], ra[31:0]}
``slt rd, ra, rb``    rd = 1 if ra < rb signed, else 0
``sltu rd, ra, rb``   rd = 1 if ra < rb unsigned, else 0
``min rd, ra, rb``    signed minimum (also ``max``)
``shl rd, ra, k``     rd = ra << k
``shr rd, ra, k``     rd = ra >> k, logical
``sar rd, ra, k``     rd = ra >> k, arithmetic
``shls rd, ra, k``    rd = sat(ra << k), signed                          SHIFT
``shlv rd, ra, rb``   as ``shl`` with the amount rb[6:0] (also ``shrv``,
                      ``sarv``). An amount of 64 or more shifts every
                      bit out.
``shlsv rd, ra, rb``  as ``shls`` with the amount rb[6:0]                SHIFT
``clz rd, ra``        number of leading zeros, 0 to 64
``ctz rd, ra``        number of trailing zeros, 0 to 64
``rseed rd, ra``      reciprocal seed, see Reciprocal                    RECIP
===================== ================================================== ========

sat() clamps to the signed range [-2^63, 2^63 - 1]. A saturating shift that
moves any bit that differs from the sign out of bit 63 (or an amount of 64 or
more on a nonzero value) gives the clamp of the sign of ra.

Class M. Each operand is a 32-bit half of its register, named by a suffix:
``.lu`` (bits 31:0, unsigned), ``.ls`` (bits 31:0, signed), ``.hu`` (bits
63:32, unsigned) and ``.hs`` (bits 63:32, signed). A missing suffix means
``.ls``. The 64-bit product p is exact. It is unsigned when both operands are
unsigned, and signed otherwise.

=============================== ============================================ =====
instruction                     operation                                    flags
=============================== ============================================ =====
``mul rd, ra.X, rb.Y``          rd = p
``mul rd, ra.X, rb.Y, k``       rd = p >> k (arithmetic if p is signed,
                                logical if unsigned, truncating)
``mulsl rd, ra.X, rb.Y, k``     rd = sat(p << k), signed clamp               MUL
=============================== ============================================ =====

Class L and load/store:

=============================== ============================================
instruction                     operation
=============================== ============================================
``ld rd, addr``                 rd = word at ls address addr
``ld rd, off(ra)``              rd = word at (ra[11:0] + off) mod 2^12
``st rb, addr``                 word at addr = rb
``st rb, off(ra)``              word at (ra[11:0] + off) mod 2^12 = rb
=============================== ============================================

A load or store issued in slot j drives ``m_ls_rd`` or ``m_ls_wr`` for one
cycle in cycle j + 2, and a load samples ``m_ls_rdata`` in cycle j + 4. A store
therefore reaches its unit before any load issued after it. The port carries
at most one transfer per cycle.

Control:

======================= ================================================
instruction             operation
======================= ================================================
``nop``                 no operation (``nop n`` assembles n of them)
``br label``            jump
``beqz ra, label``      branch if ra = 0 (also ``bnez``, ``bltz``,
                        ``bgez``, ``blez``, ``bgtz``, signed tests)
``call label``          push the return address and jump
``ret``                 return to the address on top of the stack
``end``                 the run ends, fetch stops until the next start
======================= ================================================

Pseudo-instructions: ``li rd, imm`` (``addi rd, r0, imm``), ``li64 rd, value``
(``addi``, then two ``nop`` and ``lih`` unless the value fits a sign-extended
``imm``, so 1 or 4 slots), ``mov rd, ra`` (``or rd, ra, r0``) and ``neg rd,
ra`` (``sub rd, r0, ra``).

Saturation
----------

============ ====== ==============================================
flag         bit    set by
============ ====== ==============================================
ADD          0      ``adds`` that clamps
SUB          1      ``subs`` that clamps
MUL          2      ``mulsl`` that clamps
SHIFT        3      ``shls`` or ``shlsv`` that clamps
RECIP        4      ``rseed`` of zero
============ ====== ==============================================

A flag is set at the end of the stage that detects the clamp and stays set
until the host clears it (write one to clear). The ``saturation`` event
pulses for one cycle whenever some flag goes from clear to set. A flag that
is set again while still set raises no event. When the host clears a flag in
the cycle that the program sets it, the flag stays set and the event pulses.

Reciprocal
----------

``rseed`` expects a normalized operand (bit 63 set) and returns a seed for
y = 2^63 / x_h, where x_h = ra[63:32]. The seed comes from a table of 256
entries indexed by ra[62:55], each the rounded reciprocal at the middle of its
interval, so its relative error is below 2^-9. Of an operand of zero it
returns 2^32 - 1 and sets RECIP.

The library routine ``recip`` (``ucode/lib.s``) takes x in r1 (unsigned,
nonzero) and returns y in r1 and s in r2 with::

  1/x = y * 2^-s * (1 + eps),   2^31 <= y <= 2^32 - 1,   abs(eps) < 2^-30

s is 95 - clz(x), so it lies in 32 to 95. The routine normalizes x, takes the
seed and runs two Newton-Raphson steps on x_h. It takes 46 issue cycles
including its ``call`` and ``ret``, clobbers r1 to r7 and nothing else, and
of x = 0 it returns y = 2^32 - 1 with RECIP set.

``mulhi`` (``ucode/lib.s``) takes x in r1 (signed), y in r2 (bits 31:0,
unsigned) and k in r3 (32 to 95) and returns floor(x y / 2^k) in r1, exactly.
It clobbers r1 to r6 and takes 14 issue cycles including ``call`` and
``ret``.

Register conventions
--------------------

============ ====================================================================
registers    use
============ ====================================================================
r0           zero
r1 to r7     arguments and results of routines, clobbered by every call
r8 to r31    temporaries of any section, clobbered by a section call
r32 to r39   epoch inputs, written by the main program before the sections run,
             read-only for the sections
r40 to r47   section results, each written only by the section named below
r48 to r63   temporaries of any section, clobbered by a section call
============ ====================================================================

Library routines (``ucode/lib.s``) clobber only r1 to r7 and ``C``. A section
may clobber r1 to r31, r48 to r63 and ``C``, and writes no register of r32 to
r47 other than its own results.

Epoch program
-------------

The main program (``ucode/main.s``) loads the epoch inputs, calls the
sections in a fixed order and then runs the servo (``ucode/srv.s``).

#. Load the inputs into r32 to r39.
#. ``call avar_epoch`` (``ucode/avar.s``): Allan updates of the levels due and
   the finalizes.
#. ``call ens_epoch`` (``ucode/ens.s``): ensemble update. It leaves r40 and
   r41.
#. Servo, DAC and actuation words to ``skd_srv``.
#. ``end``.

The assembler takes the files in the order main, lib, srv, avar, ens. A label
is global. ``.default name, fallback`` makes a call of an undefined ``name``
go to ``fallback``. The main program uses it so that it runs before the
Allan and ensemble sections exist. The fallback of ``avar_epoch`` returns at
once, and the fallback of ``ens_epoch`` is the ensemble with A as its sole
active member (weight 2^30). Its A runs at f_A = g (D_prev - D_base) against
the ensemble, so r42 holds that value and r40 = r32 - Q, where Q (2^-32 ns)
is the phase that A has built up against the ensemble since reset.

Each closed interval adds to Q its f_A times the interval that was in force
over it, so the ensemble time does not move when the interval changes, as in
the ensemble section (Interval change in doc/units/ens.rst). The program
forms that product in the run that opens the interval, from the interval in
force from its tick, and keeps it in state word 0x151 of ``skd_srv``. The
next run adds it to Q as it stands, so a new interval at that run's tick
does not enter it. The product and the shift of Q to phase units both round
toward minus infinity. r40 is therefore never below the exact value, and it
exceeds it by less than one phase LSB plus 2^-32 ns for each epoch since
reset.

============ ============================================================= ============
register     content                                                       format
============ ============================================================= ============
r32          x_AG, phase of A against GNSS                                 phase
r33          x_BG, phase of B against GNSS                                 phase
r34          x_AB, phase of A against B                                    phase
r35          validity: bit 0 x_AG, bit 1 x_BG, bit 2 x_AB, bit 3 e_T,      bits
             bit 4 e (residual), bit 5 x_AG took an origin
r36          GNSS reference mode (0 tracking, 1 acquisition, 2 holdover)   code
r37          residual e of the GNSS pulse from the nearest grid time       phase
r38          e_T, output time (ToD) against GNSS                           phase
r39          epoch count since reset (wraps at 2^64)                       integer
r40          x_EG, ensemble time against GNSS (written by ``ens_epoch``)   phase
r41          ensemble status: bit 0 x_EG valid (written by ``ens_epoch``)  bits
r42          f_A, A's frequency against the ensemble over the interval     fraction
             that began at this epoch's tick, including every DAC change
             fed forward so far (written by ``ens_epoch``)
============ ============================================================= ============

The servo changes the DAC after ``ens_epoch`` has run, and the new code is
sent at the next tick. ``ens_epoch`` of the next epoch therefore feeds the
change forward, as g (D - D_prev), from the ``skd_srv`` words below. The
servo itself adds that change for the interval after the next tick.

======= ======================================================== ==========
ls word content                                                  format
======= ======================================================== ==========
0x101   g, EFC gain per DAC LSB                                  fraction,
                                                                 unsigned
0x104   D_base, the DAC code at which A runs free of steering    code
0x141   D_prev, the DAC code written by the last servo run,      code
        which is the code in force from this epoch's tick
======= ======================================================== ==========

Number formats
--------------

Every quantity shared between units uses one of these formats. A section
documents its own internal formats.

=========== ============================ =============================================
name        unit of one LSB              note
=========== ============================ =============================================
phase       2^-16 ns, signed 64 bits     the fine unit of the timestamp path
frequency   2^-32 ns per epoch, signed   phase change per epoch with 16 more bits
rate        2^-48, signed                fractional frequency, as ``loop_rate``
fraction    2^-64, signed                fractional frequency inside the program
weight      2^-30, unsigned              ensemble weights sum to exactly 2^30
=========== ============================ =============================================

Run control
-----------

``program_start`` starts a run at address 0 with an empty return stack. The
run's cycle count is the number of cycles from the cycle after
``program_start`` up to and including the cycle in which ``end`` issues. A
``program_start`` that arrives while a run is active (from its start pulse to
its ``end`` cycle, inclusive) is an overrun. The running program goes on, the
new start is dropped, so that epoch is skipped, ``overrun`` pulses in the
next cycle and the overrun count and status bit are updated. A run that does
not issue ``end`` within 65,535 cycles is stopped, counted as a timeout and
reports 65,535 as its cycle count.

The specification bounds a run to 3,000 cycles in the worst epoch. The bound
checker asserts this on every run, and the host can read the last and worst
cycle counts (doc/regs/alu.rst).

Reset
-----

``rst`` stops a run at once. During reset and in the first cycle after it,
``m_ls_rd``, ``m_ls_wr`` and the events are low, and the unit acknowledges
no register request, because the host bus keeps at most one open and none
arrives then. A ``program_start`` in the first cycle after reset is ignored.
