; SERVO WORDS
        .equ    LS_SRV_LOOP, 0x100
        .equ    LS_SRV_EFC_GAIN, 0x101
        .equ    LS_SRV_DAC_MIN, 0x102
        .equ    LS_SRV_DAC_MAX, 0x103
        .equ    LS_SRV_DAC_BASE, 0x104
        .equ    LS_SRV_SLEW_BOUND, 0x105
        .equ    LS_SRV_ACQ_THRESHOLD, 0x106
        .equ    LS_SRV_INTERVAL, 0x107
        .equ    LS_SRV_STATUS, 0x108
        .equ    LS_SRV_INTERVAL_NEXT, 0x10B
        .equ    LS_SRV_RATE, 0x110
        .equ    LS_SRV_DAC, 0x111
        .equ    LS_SRV_STEP, 0x112
        .equ    LS_SRV_SLEW_COUNT, 0x113
        .equ    LS_SRV_SLEW_GO, 0x114
        .equ    LS_SRV_READY, 0x115
        .equ    LS_SRV_LOOP_STATE, 0x116

        ; program state
        .equ    ST_D_PREV, 0x141
        .equ    ST_F, 0x142
        .equ    ST_FIT_SUM, 0x143
        .equ    ST_FIT_RUN, 0x144
        .equ    ST_FIT_INDEX, 0x145
        .equ    ST_SLOPE, 0x146
        .equ    ST_ACQ_WAIT, 0x147
        .equ    ST_I_KEY, 0x148
        .equ    ST_I_Y, 0x149
        .equ    ST_I_S, 0x14A
        .equ    ST_G_KEY, 0x14B
        .equ    ST_G_Y, 0x14C
        .equ    ST_G_S, 0x14D
        .equ    ST_H_KEY, 0x14E
        .equ    ST_H_Y, 0x14F
        .equ    ST_H_S, 0x152
        .equ    ST_B_KEY, 0x153
        .equ    ST_B_Y, 0x154
        .equ    ST_B_S, 0x155
        .equ    ST_FIT_LOG2, 0x156      ; h of the block in progress
        .equ    ST_FIRST, 0x141
        .equ    ST_LAST, 0x156

        .equ    MODE_TRACK, 0
        .equ    MODE_ACQUIRE, 1
        .equ    MODE_HOLDOVER, 2
        .equ    VALID_E_T, 8
        .equ    VALID_E, 16
        .equ    SLEW_MAX_FINE, 1 << 27

        .reg    loop, r16
        .reg    tc, r17
        .reg    fit, r18
        .reg    slewing, r19
        .reg    integ, r20
        .reg    integ_old, r21
        .reg    dprev, r22
        .reg    gain, r23
        .reg    prop, r24
        .reg    updated, r25
        .reg    code, r26
        .reg    skip, r27               ; epochs to skip, as the last run left it

; SERVO
servo:
        ld      loop, LS_SRV_LOOP
        ld      slewing, LS_SRV_STATUS
        ld      integ, ST_F
        ld      dprev, ST_D_PREV
        ld      gain, LS_SRV_EFC_GAIN
        ld      skip, ST_ACQ_WAIT
        shr     r9, loop, 16
        andi    r10, slewing, 2         ; interval moved at this tick
        andi    tc, loop, 0xF
        shr     fit, loop, 8
        andi    slewing, slewing, 1
        andi    r9, r9, 1               ; enable
        beqz    r10, servo_ready
        st      r0, ST_FIT_SUM          ; a block spans one interval only
        st      r0, ST_FIT_RUN
        st      r0, ST_FIT_INDEX
servo_ready:
        beqz    r9, servo_off
        andi    fit, fit, 0xF
        call    cache_interval
        call    cache_gain
        addi    r9, skip, -1
        addi    r8, r36, -MODE_HOLDOVER
        mov     integ_old, integ
        max     r9, r9, r0
        li      prop, 0
        li      updated, 0
        st      r9, ST_ACQ_WAIT         ; counts down in every mode
        beqz    r36, track
        beqz    r8, holdover
        call    acquire
        br      actuate

; TRACKING
; v = u 2^48 / I_ns is the error as a fraction of the interval, in 2^-64.
; I is the interval of the next epoch, over which the rate and code written
; here apply. It differs from the one in force in the epoch before a change.
track:
        andi    r8, r35, VALID_E_T
        nop     2
        beqz    r8, actuate             ; no measurement, coast
        bnez    slewing, actuate
        li      r9, 1
        ld      r10, ST_I_Y
        ld      r11, ST_I_S
        shl     r9, r9, 31
        nop     2
        addi    r12, r9, -1
        sub     r13, r0, r9
        nop     1
        min     r14, r38, r12
        nop     2
        max     r14, r14, r13           ; u clamped to 32 bits
        addi    r15, r11, -48
        nop     1
        mul     r14, r14.ls, r10.lu     ; u y_I
        bltz    r15, track_left
        nop     3
        sarv    r14, r14, r15
        br      track_gains
track_left:
        neg     r15, r15
        nop     3
        shlsv   r14, r14, r15
track_gains:
        addi    r9, tc, -1
        add     r10, tc, tc
        nop     1
        sarv    prop, r14, r9           ; P = v / 2^(m-1)
        sarv    r10, r14, r10           ; v / 2^(2m)
        nop     2
        adds    integ, integ, r10
        li      updated, 1
        br      actuate

; HOLDOVER
; F advances by floor(a I_us / 2^32), with a in 2^-96 per us and I the
; interval of the next epoch.
holdover:
        ld      r8, ST_SLOPE
        ld      r9, LS_SRV_INTERVAL_NEXT
        nop     4
        mul     r10, r8.lu, r9.lu, 32
        mul     r11, r8.hs, r9.lu
        nop     4
        add     r10, r10, r11
        nop     2
        adds    integ, integ, r10

; DAC AND RATE
; The DAC takes floor(-F / g) whole LSBs above D_base. A clamped code holds
; the integrator at its old value.
actuate:
        ld      r2, ST_G_Y
        ld      r3, ST_G_S
        ld      r10, LS_SRV_DAC_BASE
        ld      r11, LS_SRV_DAC_MIN
        ld      r12, LS_SRV_DAC_MAX
        neg     r1, integ
        nop     2
        call    mulhi
        add     code, r10, r1
        nop     2
        max     r13, code, r11
        nop     2
        min     r13, r13, r12
        nop     2
        sub     r14, r13, code
        nop     2
        beqz    r14, actuate_free
        mov     integ, integ_old
        li      updated, 0
actuate_free:
        sub     r15, r13, dprev         ; DAC change
        st      code, LS_SRV_DAC        ; the unit clamps it and raises dac_limit
        st      r13, ST_D_PREV
        mul     r15, r15.ls, gain.lu    ; g dD
        li      r9, 1
        sub     r8, r0, prop
        nop     1
        shl     r9, r9, 15
        sub     r8, r8, integ           ; y = -P - F
        nop     1
        add     r15, r15, r42           ; A against the ensemble, next interval
        nop     2
        subs    r8, r8, r15             ; r = y - f
        nop     2
        adds    r8, r8, r9
        li      r10, 1
        nop     1
        sar     r8, r8, 16
        shl     r10, r10, 31
        nop     2
        addi    r11, r10, -1
        sub     r12, r0, r10
        nop     1
        min     r8, r8, r11
        nop     2
        max     r8, r8, r12
        st      integ, ST_F
        nop     1
        st      r8, LS_SRV_RATE
        beqz    updated, servo_fit_restart
        call    fit_update
        br      servo_state
servo_fit_restart:
        st      r0, ST_FIT_SUM
        st      r0, ST_FIT_RUN
        st      r0, ST_FIT_INDEX
servo_state:
        li      r8, MODE_HOLDOVER
        xori    r13, updated, 1         ; integrator held
        nop     1
        sub     r8, r36, r8
        shl     r13, r13, 1
        nop     1
        beqz    r8, servo_holdover_flag
        st      r13, LS_SRV_LOOP_STATE
        ret
servo_holdover_flag:
        ori     r13, r13, 1
        nop     2
        st      r13, LS_SRV_LOOP_STATE
        ret

servo_off:
        ret

; STATE AFTER RESET
; Called by the main program before the first inputs are read.
servo_init:
        ld      r8, LS_SRV_DAC_BASE
        li      r9, -1
        li      r10, ST_FIRST - 1
servo_init_clear:
        nop     2
        st      r0, 0(r10)
        addi    r10, r10, 1
        li      r11, ST_LAST
        nop     2
        sub     r11, r11, r10
        nop     2
        bgez    r11, servo_init_clear
        st      r0, 0x150               ; ensemble fallback state
        st      r0, 0x151
        st      r8, ST_D_PREV
        st      r9, ST_I_KEY
        st      r9, ST_G_KEY
        st      r9, ST_H_KEY
        st      r9, ST_B_KEY
        st      r0, LS_SRV_READY
        ret

; RECIPROCAL CACHES
; Each reciprocal is kept with the value it was taken of and is taken again
; only when that value changes.
cache_interval:
        ld      r8, LS_SRV_INTERVAL_NEXT
        ld      r9, ST_I_KEY
        li      r11, 1000
        nop     3
        sub     r10, r8, r9
        nop     2
        bnez    r10, cache_interval_new
        ret
cache_interval_new:
        mul     r1, r8.lu, r11.lu       ; interval in ns
        st      r8, ST_I_KEY
        nop     3
        call    recip
        st      r1, ST_I_Y
        st      r2, ST_I_S
        ret

cache_gain:
        ld      r9, ST_G_KEY
        nop     4
        sub     r10, gain, r9
        nop     2
        bnez    r10, cache_gain_new
        ret
cache_gain_new:
        mov     r1, gain
        st      gain, ST_G_KEY
        nop     1
        call    recip
        st      r1, ST_G_Y
        st      r2, ST_G_S
        ret

; K = (N^3 - N) I_us with N = 2^h. It works in r1 to r7 only, because the
; fit keeps its sums in r8 to r10 across the call.
cache_fit:
        ld      r4, ST_H_KEY
        ld      r7, LS_SRV_INTERVAL
        add     r5, fit, fit
        li      r6, 1
        nop     1
        add     r5, r5, fit
        shlv    r2, r6, fit             ; N
        nop     2
        shlv    r1, r6, r5              ; N^3
        nop     2
        sub     r1, r1, r2
        nop     2
        mul     r1, r1.lu, r7.lu
        nop     4
        sub     r5, r1, r4
        nop     2
        bnez    r5, cache_fit_new
        ret
cache_fit_new:
        st      r1, ST_H_KEY
        call    recip
        st      r1, ST_H_Y
        st      r2, ST_H_S
        ret

cache_bound:
        ld      r8, LS_SRV_SLEW_BOUND
        ld      r9, ST_B_KEY
        nop     4
        sub     r10, r8, r9
        nop     2
        bnez    r10, cache_bound_new
        ret
cache_bound_new:
        mov     r1, r8
        st      r8, ST_B_KEY
        nop     1
        call    recip
        st      r1, ST_B_Y
        st      r2, ST_B_S
        ret

; ACQUISITION
; A lagging ToD (e < 0) is stepped forward by -e. A leading one is slewed
; back by R = min(e, 2^27) 12 2^32 units of 2^-48/12 ns, split into n
; cycles of the bound b and a remainder. A request blocks the next two
; epochs of any mode, because the pulse of the first was measured before the
; correction.
acquire:
        bnez    skip, acquire_done
        ld      r9, LS_SRV_ACQ_THRESHOLD
        andi    r10, r35, VALID_E
        neg     r11, r37
        nop     2
        max     r12, r37, r11           ; |e|
        nop     2
        sub     r12, r9, r12
        beqz    r10, acquire_done
        bnez    slewing, acquire_done
        bgez    r12, acquire_done       ; within the threshold
        li      r13, 2
        nop     2
        st      r13, ST_ACQ_WAIT
        bltz    r37, acquire_step
        call    cache_bound
        li      r8, SLEW_MAX_FINE
        li      r9, 12
        ld      r11, LS_SRV_SLEW_BOUND
        ld      r2, ST_B_Y
        ld      r3, ST_B_S
        min     r10, r37, r8
        nop     2
        mul     r10, r10.lu, r9.lu      ; R / 2^32
        nop     4
        shl     r14, r10, 32            ; R
        sltu    r13, r10, r11           ; n fits 32 bits
        nop     2
        mov     r1, r14
        beqz    r13, acquire_slew_max
        call    mulhi                   ; n = floor(R / b), give or take a few
        mul     r4, r1.lu, r11.lu
        mul     r5, r1.hu, r11.lu
        mul     r6, r1.lu, r11.hu
        mov     r15, r1
        nop     3
        add     r5, r5, r6
        nop     2
        shl     r5, r5, 32
        nop     2
        add     r4, r4, r5              ; n b
        nop     2
        sub     r13, r14, r4            ; remainder
        nop     2
acquire_fix_low:
        bgez    r13, acquire_fix_high
        addi    r15, r15, -1
        add     r13, r13, r11
        nop     2
        br      acquire_fix_low
acquire_fix_high:
        sub     r12, r13, r11
        nop     2
        bltz    r12, acquire_slew
        addi    r15, r15, 1
        mov     r13, r12
        nop     2
        br      acquire_fix_high
acquire_slew_max:
        li      r15, -1
        li      r13, 0
        nop     1
        shr     r15, r15, 32
        nop     2
acquire_slew:
        li      r12, 1
        st      r15, LS_SRV_SLEW_COUNT
        nop     1
        shl     r12, r12, 63
        nop     2
        or      r13, r13, r12           ; slew back
        nop     2
        st      r13, LS_SRV_SLEW_GO
        ret
acquire_step:
        st      r11, LS_SRV_STEP
        ret
acquire_done:
        ret

; AGING FIT
; Blocks of N = 2^h tracking epochs of f = F / 2^8. With A0 the sum of f
; and T the sum of its running sums, the least-squares slope of a block is
; 6 ((N + 1) A0 - 2 T) / (N^3 - N) in f units per epoch. It is kept per us,
; as a = slope 2^40 / I_us in 2^-96 per us, so that it survives a change of
; the interval.
fit_update:
        sar     r11, integ, 8
        ld      r10, ST_FIT_INDEX
        ld      r14, ST_FIT_LOG2
        ld      r8, ST_FIT_SUM
        ld      r9, ST_FIT_RUN
        li      r12, 1
        addi    r10, r10, 1
        sub     r14, r14, fit
        shlv    r12, r12, fit           ; N
        adds    r8, r8, r11
        bnez    r14, fit_new_log2
fit_count:
        sub     r13, r10, r12
        adds    r9, r9, r8
        st      fit, ST_FIT_LOG2
        bnez    r13, fit_store
        call    cache_fit
        shlsv   r14, r8, fit
        shls    r15, r9, 1              ; 2 T
        ld      r2, ST_H_Y
        adds    r14, r14, r8            ; (N + 1) A0
        ld      r3, ST_H_S
        nop     1
        subs    r14, r14, r15
        nop     2
        shls    r15, r14, 2
        shls    r14, r14, 1
        nop     2
        adds    r1, r14, r15            ; q = 6 ((N + 1) A0 - 2 T)
        nop     2

        ; a = q y 2^(40 - s), a right shift for K from 2^40 up and a left one below
        mul     r4, r1.lu, r2.lu, 32
        mul     r5, r1.hs, r2.lu
        addi    r6, r3, -72
        nop     3
        add     r1, r4, r5              ; floor(q y / 2^32)
        bltz    r6, fit_left
        nop     1
        sarv    r1, r1, r6
        br      fit_slope
fit_left:
        neg     r6, r6
        nop     2
        shlsv   r1, r1, r6
fit_slope:
        li      r8, 0
        li      r9, 0
        li      r10, 0
        st      r1, ST_SLOPE
fit_store:
        st      r8, ST_FIT_SUM
        st      r9, ST_FIT_RUN
        st      r10, ST_FIT_INDEX
        ret

; A block of another h restarts with this epoch's f as its only term. The
; sums are taken before the compare resolves, so they are set here rather
; than cleared.
fit_new_log2:
        mov     r8, r11
        li      r9, 0
        li      r10, 1
        br      fit_count
