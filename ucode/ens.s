; ENSEMBLE
; Word addresses of skd_ens, its member blocks (A = 0, B = 1) and the
; Allan words it reads.
.equ    EN_PHASE, 0x200
.equ    EN_DAC_LAST, 0x201
.equ    EN_GAINS, 0x202
.equ    EN_CAP, 0x203
.equ    EN_KSIGMA2, 0x204
.equ    EN_DROP_EPOCHS, 0x205
.equ    EN_MIN_PAIRS, 0x206
.equ    EN_CHECK, 0x208
.equ    EN_STATUS, 0x209
.equ    EN_A, 0x210
.equ    EN_B, 0x220
.equ    EN_WEIGHT, 0
.equ    EN_FREQ, 1
.equ    EN_FREQ_GNSS, 2
.equ    EN_REF_LAST, 3
.equ    EN_GNSS_LAST, 4
.equ    EN_VARIANCE, 5
.equ    EN_DROP, 6
.equ    EN_FLAGS, 7
.equ    EN_DEFAULT, 8
.equ    EN_DROP_EVENT, 9
.equ    EN_AV_INTERVAL, 0x304
.equ    EN_AV_TAU0, 0x308
.equ    EN_AV_PAIRS0, 0x406
.equ    EN_CACHE_INTERVAL, 0x20A
.equ    EN_CACHE_RECIP, 0x20B
.equ    EN_SRV_GAIN, 0x101
.equ    EN_SRV_D_BASE, 0x104
.equ    EN_SRV_D_PREV, 0x141
.equ    EN_ONE, 0x40000000
.equ    EN_HALF, 0x20000000
.equ    EN_V_FLOOR, 1553445925          ; q^2 / 12 in 2^-48 ns^2, q = 1 / 122.88 ns
.equ    EN_ORIGIN, 0x20                 ; r35: x_AG took an origin

; register names of the section
.reg    fa, r8
.reg    fb, r9
.reg    fga, r10
.reg    fgb, r11
.reg    xlast, r12
.reg    galast, r13
.reg    gblast, r14
.reg    flaga, r15
.reg    flagb, r16
.reg    dropa, r17
.reg    dropb, r18
.reg    x0, r19
.reg    gains, r21
.reg    cap, r22
.reg    k2, r23
.reg    dropn, r24
.reg    inorm, r25
.reg    ishift, r26
.reg    enew, r27
.reg    tau, r30
.reg    rtau, r31
.reg    pga, r48
.reg    pgb, r49
.reg    va, r50
.reg    vb, r51
.reg    ga, r52
.reg    gb, r53
.reg    dxb, r54
.reg    xb, r55
.reg    availb, r56
.reg    acta, r57
.reg    actb, r58
.reg    wa, r59
.reg    wb, r60
.reg    status, r61

; EPOCH ENTRY
; AT1 update of the ensemble phase, weights, step test and frequencies.
; Leaves r40 = x_EG, r41 = its validity and r42 = f_A.
.results ens_epoch, r40, r41, r42
ens_epoch:
        ld      fa, EN_A+EN_FREQ
        ld      fb, EN_B+EN_FREQ
        ld      fga, EN_A+EN_FREQ_GNSS
        ld      fgb, EN_B+EN_FREQ_GNSS
        ld      xlast, EN_B+EN_REF_LAST
        ld      galast, EN_A+EN_GNSS_LAST
        ld      gblast, EN_B+EN_GNSS_LAST
        ld      flaga, EN_A+EN_FLAGS
        ld      flagb, EN_B+EN_FLAGS
        ld      dropa, EN_A+EN_DROP
        ld      dropb, EN_B+EN_DROP
        ld      x0, EN_PHASE
        ld      gains, EN_GAINS
        ld      cap, EN_CAP
        ld      k2, EN_KSIGMA2
        ld      dropn, EN_DROP_EPOCHS
        ld      enew, EN_AV_INTERVAL
        ld      r28, EN_AV_PAIRS0
        ld      r29, EN_MIN_PAIRS
        ld      tau, EN_CACHE_INTERVAL
        ld      rtau, EN_CACHE_RECIP
        ld      r20, EN_SRV_D_BASE
        li      r3, 1
        li      r4, 1000
        li      status, 0

        ; E_new in ns, and tau = E_old, the length of the epoch closed now
        andi    flaga, flaga, 3         ; unavailable and stepped are per epoch
        andi    flagb, flagb, 3
        max     enew, enew, r3          ; at least 1 us before the first interval
        nop     2
        mul     enew, enew.lu, r4.lu
        nop     4
        bnez    tau, ens_tau_known

        ; The first run after reset closes an epoch of E_new and takes the
        ; steering from D_base, so that the ensemble starts on A's own time.
        mov     r1, enew
        st      r20, EN_DAC_LAST
        call    recip                   ; 1/E_new = y 2^-s
        shl     r3, r2, 32
        mov     tau, enew
        nop     1
        or      rtau, r1, r3
        st      enew, EN_CACHE_INTERVAL
        nop     1
        st      rtau, EN_CACHE_RECIP

        ; tau^2, normalized
ens_tau_known:
        mul     r1, tau.lu, tau.lu
        nop     4
        clz     ishift, r1
        nop     2
        shlv    inorm, r1, ishift

        ; drop countdown
        sltu    r3, r0, dropa
        sltu    r4, r0, dropb
        nop     2
        sub     dropa, dropa, r3
        sub     dropb, dropb, r4

        ; Predictions over the closed epoch, f tau in 2^-32 ns, rounded to
        ; nearest. A floor here would bias every frequency estimate by half
        ; an LSB per epoch, 1.2e-14 at 10 us, which turns into 12 fs per
        ; epoch once the interval grows to 1 s.
        shls    r1, fa, 1
        mov     r2, tau
        li      r3, 33
        nop     2
        call    ens_round
        mov     ga, r1
        shls    r1, fb, 1
        nop     2
        call    ens_round
        mov     gb, r1
        shls    r1, fga, 1
        nop     2
        call    ens_round
        mov     pga, r1
        shls    r1, fgb, 1
        nop     2
        call    ens_round
        mov     pgb, r1

        ; measurements, B against A in 2^-32 ns
        shr     r5, r35, 2
        andi    r6, flagb, 1            ; B's last reading is known
        subs    xb, r0, r34
        nop     1
        andi    r5, r5, 1
        shls    xb, xb, 16
        nop     1
        and     availb, r5, r6
        nop     2
        sub     dxb, xb, xlast
        nop     2
        sub     gb, gb, dxb

        ; variances at tau, measured or default
        ; V = sigma^2 tau^2 in 2^-48 ns^2 from the binary32 words: mantissa m
        ; and exponent e give V = m * inorm_h * 2^(e - 70 - ishift), at least
        ; V_FLOOR.
        max     r29, r29, r0
        li      r3, 1
        nop     2
        max     r29, r29, r3
        nop     2
        sltu    r4, r28, r29            ; too few pairs
        nop     2
        beqz    r4, ens_measured
        ori     status, status, 2
        ld      r1, EN_A+EN_DEFAULT
        ld      r20, EN_B+EN_DEFAULT
        li      r7, 0x800000
        br      ens_variance_words
ens_measured:
        ld      r1, EN_AV_TAU0+1        ; A in the high half
        ld      r20, EN_AV_TAU0+2       ; B in the low half
        li      r7, 0x800000
        nop     2
        shr     r1, r1, 32
ens_variance_words:
        nop     1
        shr     r3, r20, 23
        andi    r20, r20, 0x7FFFFF
        shr     r2, r1, 23
        andi    r3, r3, 255             ; exponents
        andi    r1, r1, 0x7FFFFF
        or      r20, r20, r7            ; mantissas with the leading one
        andi    r2, r2, 255
        or      r1, r1, r7
        addi    r3, r3, -70
        mul     r20, r20.lu, inorm.hu
        addi    r2, r2, -70
        mul     r1, r1.lu, inorm.hu
        sub     r3, r3, ishift          ; shift of B
        sub     r2, r2, ishift          ; shift of A
        li      r7, EN_V_FLOOR
        sub     r5, r0, r3
        sub     r4, r0, r2
        max     r3, r3, r0
        max     r5, r5, r0
        max     r2, r2, r0
        max     r4, r4, r0
        shlsv   r20, r20, r3            ; left by the positive part, saturated
        shlsv   r1, r1, r2
        nop     1
        shrv    r20, r20, r5            ; right by the negative part
        shrv    r1, r1, r4
        nop     1
        max     vb, r20, r7
        max     va, r1, r7
        nop     2
        st      va, EN_A+EN_VARIANCE
        st      vb, EN_B+EN_VARIANCE

        ; active members and their weights
        sltu    acta, r0, dropa
        nop     2
        xori    acta, acta, 1
        sltu    actb, r0, dropb
        nop     2
        xori    actb, actb, 1
        nop     2
        and     actb, actb, availb
        nop     2
        call    ens_weights

        ; step test, only with both members active
        and     r3, acta, actb
        nop     2
        beqz    r3, ens_update
        call    ens_mean
        mov     r62, r1                 ; weighted mean of g
        nop     2
        sub     r1, ga, r62
        mov     r2, va
        call    ens_test
        mov     r63, r1                 ; A is a candidate
        sub     r1, gb, r62
        mov     r2, vb
        call    ens_test
        mov     r4, r1                  ; B is a candidate
        subs    r1, ga, gb
        adds    r2, va, vb
        call    ens_test                ; the pair test: g_A - g_B against V_A + V_B
        and     r63, r63, r1
        and     r4, r4, r1
        nop     2
        or      r3, r63, r4
        nop     2
        beqz    r3, ens_update
        ori     status, status, 8

        ; which member stepped: GNSS decides while both readings span the
        ; epoch without an origin of x_AG
        andi    r5, r35, 3
        and     r6, flaga, flagb
        andi    r7, r35, EN_ORIGIN
        xori    r5, r5, 3
        andi    r6, r6, 2
        nop     2
        bnez    r5, ens_drop
        beqz    r6, ens_drop
        bnez    r7, ens_drop
        ori     status, status, 4
        sub     r1, r32, galast
        sub     r2, r33, gblast
        nop     2
        shls    r1, r1, 16
        shls    r2, r2, 16
        nop     2
        subs    r1, r1, pga             ; innovation of A against GNSS
        subs    r2, r2, pgb
        nop     2
        subs    r5, r0, r1
        subs    r6, r0, r2
        nop     2
        max     r1, r1, r5
        max     r2, r2, r6
        nop     2
        slt     r4, r1, r2              ; B stepped if its innovation is larger
        nop     2
        xori    r63, r4, 1
ens_drop:
        nop     2
        beqz    r63, ens_drop_b
        mov     dropa, dropn
        li      acta, 0
        ori     flaga, flaga, 8
        st      r0, EN_A+EN_DROP_EVENT
ens_drop_b:
        nop     2
        beqz    r4, ens_reweigh
        mov     dropb, dropn
        li      actb, 0
        ori     flagb, flagb, 8
        st      r0, EN_B+EN_DROP_EVENT
ens_reweigh:
        nop     1
        call    ens_weights

        ; ensemble phase
ens_update:
        or      r3, acta, actb
        nop     2
        bnez    r3, ens_weighted
        ori     status, status, 1       ; every member dropped, coast on A
        mov     r1, ga
        br      ens_phase
ens_weighted:
        call    ens_mean
ens_phase:
        mov     r20, r1                 ; change of x0 this epoch
        add     r2, gb, dxb             ; p_B
        sub     r22, ga, gb
        add     x0, x0, r1
        sub     r4, r0, availb
        sub     r3, r32, galast         ; GNSS readings
        sub     r7, r33, gblast
        sub     r62, r2, r20            ; B's prediction against the ensemble
        and     r22, r22, r4            ; d = g_A - g_B while B is available
        shl     r3, r3, 16
        shl     r7, r7, 16
        nop     1
        sub     r24, r3, pga
        sub     r25, r7, pgb

        ; Innovations of A and B in 2^-48 ns, -w_B d and (1 - w_B) d, which
        ; equal dx0 - p_A and dX_B + dx0 - p_B. Formed from the one product,
        ; their weighted sum is zero to 2^-48 ns, so the rounding of the
        ; phases cannot walk the frequency of the ensemble away.
        shls    r1, r22, 19
        mov     r2, wb
        li      r3, 33
        nop     2
        call    ens_round               ; w_B d
        shl     r23, r22, 16
        sub     r22, r0, r1
        nop     1
        sub     r23, r23, r1

        ; Updates are masked off where their inputs are missing. They use
        ; wrapping arithmetic before the mask, so that a masked one sets no
        ; saturation flag.
        andi    r3, r35, 1              ; x_AG valid now and last epoch
        andi    r4, flaga, 2
        shr     r5, r35, 1
        andi    r6, flagb, 2
        andi    r7, r35, EN_ORIGIN
        shr     r4, r4, 1
        andi    r5, r5, 1
        shr     r6, r6, 1
        sltu    r7, r0, r7
        nop     2
        and     r3, r3, r4
        and     r5, r5, r6
        xori    r7, r7, 1               ; no origin
        nop     2
        and     r3, r3, r7
        and     r5, r5, r7
        nop     2
        sub     r3, r0, r3
        sub     r5, r0, r5
        nop     2
        and     r24, r24, r3
        and     r25, r25, r5

        ; Filter shift of each member, KR while dropped, plus the shift of
        ; 1/tau. What the shift lacks of 33 moves into the innovation, which
        ; is small enough not to saturate there.
        andi    r3, gains, 31           ; KF
        shr     r4, gains, 8
        sltu    r5, r0, dropa
        sltu    r6, r0, dropb
        shr     r1, rtau, 32            ; s of 1/tau
        andi    r4, r4, 31              ; KR
        sub     r5, r0, r5              ; all ones while dropped
        sub     r6, r0, r6
        addi    r1, r1, -16
        sub     r4, r4, r3
        nop     2
        and     r5, r4, r5
        and     r6, r4, r6
        add     r3, r3, r1
        li      r7, 33
        nop     1
        add     r5, r5, r3              ; k of A
        add     r6, r6, r3              ; k of B
        nop     2
        sub     r26, r7, r5
        sub     r29, r7, r6
        nop     2
        max     r26, r26, r0            ; left shift of A's innovations
        max     r29, r29, r0
        nop     2
        add     r28, r5, r26
        add     r63, r6, r29
        addi    r48, r26, 16            ; GNSS innovations are in 2^-32 ns
        addi    r49, r29, 16

        ; f += u / (tau 2^K), in 2^-64
        shlsv   r1, r22, r26
        mov     r2, rtau
        mov     r3, r28
        nop     2
        call    ens_round
        add     fa, fa, r1
        shlsv   r1, r24, r48
        nop     2
        call    ens_round
        add     fga, fga, r1
        shlsv   r1, r23, r29
        mov     r3, r63
        nop     2
        call    ens_round
        add     fb, fb, r1
        shlsv   r1, r25, r49
        nop     2
        call    ens_round
        add     fgb, fgb, r1

        ; B's last reading, measured or predicted
        andi    r1, r35, 4
        andi    r2, flagb, 1
        nop     2
        bnez    r1, ens_ref_measured
        beqz    r2, ens_gnss_b_done
        add     xlast, xlast, r62
        br      ens_gnss_b_done
ens_ref_measured:
        mov     xlast, xb
        ori     flagb, flagb, 1
ens_gnss_b_done:

        ; flags: reading known, GNSS reading valid, unavailable, stepped
        andi    r1, r35, 1
        andi    r2, r35, 2
        andi    flaga, flaga, 9
        andi    flagb, flagb, 9
        shl     r1, r1, 1
        xori    r3, availb, 1
        ori     flaga, flaga, 1
        or      flagb, flagb, r2
        shl     r3, r3, 2
        or      flaga, flaga, r1
        nop     1
        or      flagb, flagb, r3

        ; the new interval: E_old becomes E_new
        sub     r1, enew, tau
        nop     2
        beqz    r1, ens_feed
        mov     r1, enew
        call    recip
        shl     r3, r2, 32
        st      enew, EN_CACHE_INTERVAL
        nop     1
        or      r2, r1, r3
        nop     2
        st      r2, EN_CACHE_RECIP

        ; feed-forward of the code in force from this tick, g (D - D_last)
ens_feed:
        ld      r20, EN_DAC_LAST
        ld      r1, EN_SRV_D_PREV
        ld      r3, EN_SRV_GAIN
        nop     4
        sub     r2, r1, r20
        st      r1, EN_DAC_LAST
        nop     1
        mul     r1, r2.ls, r3.lu        ; g dD, fraction
        nop     4
        add     fa, fa, r1
        add     fga, fga, r1

        ; state back to the unit, then the weight check
        st      fb, EN_B+EN_FREQ
        st      fgb, EN_B+EN_FREQ_GNSS
        st      fa, EN_A+EN_FREQ
        st      fga, EN_A+EN_FREQ_GNSS
        st      xlast, EN_B+EN_REF_LAST
        st      r32, EN_A+EN_GNSS_LAST
        st      r33, EN_B+EN_GNSS_LAST
        st      flaga, EN_A+EN_FLAGS
        st      flagb, EN_B+EN_FLAGS
        st      dropa, EN_A+EN_DROP
        st      dropb, EN_B+EN_DROP
        st      wa, EN_A+EN_WEIGHT
        st      wb, EN_B+EN_WEIGHT
        st      x0, EN_PHASE
        st      status, EN_STATUS
        st      r0, EN_CHECK

        ; ensemble time against GNSS, in phase units, and f_A for the servo
        li      r1, 0x8000
        mov     r42, fa
        nop     1
        add     r1, x0, r1
        andi    r41, r35, 1
        nop     1
        sar     r1, r1, 16
        nop     2
        sub     r40, r32, r1
        ret

; ROUNDED MULTIPLY HIGH
; In r1 = x (signed), r2 = y (unsigned, bits 31:0), r3 = k (33 to 96).
; Out r1 = round(x * y / 2^k), halves up.
.results ens_round, r1
ens_round:
        mul     r4, r1.lu, r2.lu, 32
        mul     r5, r1.hs, r2.lu
        addi    r6, r3, -33
        nop     3
        add     r4, r4, r5              ; floor(x * y / 2^32)
        nop     2
        sarv    r1, r4, r6              ; floor(x * y / 2^(k - 1))
        nop     2
        addi    r1, r1, 1
        nop     2
        sar     r1, r1, 1
        ret

; WEIGHTS
; From acta, actb, va, vb and cap into wa and wb, summing to 2^30 while any
; member is active.
.results ens_weights, wa, wb
ens_weights:
        li      wa, 0
        li      wb, 0
        add     r3, acta, actb
        li      r4, EN_ONE
        nop     1
        addi    r3, r3, -1
        nop     2
        bltz    r3, ens_weights_done
        bgtz    r3, ens_weights_two
        mov     wa, r4
        beqz    acta, ens_weights_b_only
        ret
ens_weights_b_only:
        mov     wb, r4
        li      wa, 0
        nop     2
        ret
ens_weights_two:
        add     r1, va, vb
        nop     2
        call    recip                   ; 1/(V_A + V_B) = y 2^-s
        clz     r3, vb
        clz     r4, va
        nop     2
        shlv    r5, vb, r3
        shlv    r6, va, r4
        add     r3, r3, r2
        add     r4, r4, r2
        mul     r5, r5.hu, r1.lu        ; V_B y, weight of A before its shift
        mul     r6, r6.hu, r1.lu
        addi    r3, r3, -62
        addi    r4, r4, -62
        nop     2
        shrv    wa, r5, r3
        shrv    wb, r6, r4
        li      r7, EN_ONE
        nop     2
        min     wa, wa, r7
        nop     2
        sub     r1, r7, wa
        nop     2
        min     wb, wb, r1

        ; cap over the active members, at least 2^29 with two
        li      r2, EN_HALF
        nop     2
        max     r2, cap, r2
        nop     2
        sub     r3, r2, wa
        sub     r4, r2, wb
        sub     r5, r7, r2              ; what the other member keeps
        nop     1
        bgez    r3, ens_cap_b
        mov     wa, r2
        mov     wb, r5
        br      ens_remainder
ens_cap_b:
        bgez    r4, ens_remainder
        mov     wb, r2
        mov     wa, r5
        nop     1

        ; remainder to the largest weight below the cap, then the other
ens_remainder:
        nop     2
        add     r1, wa, wb
        slt     r6, wa, wb              ; B first when its weight is larger
        nop     2
        sub     r1, r7, r1              ; remainder
        sub     r3, r2, wa              ; room of A
        sub     r4, r2, wb
        bnez    r6, ens_rem_b_first
        min     r5, r1, r3
        nop     2
        add     wa, wa, r5
        sub     r1, r1, r5
        nop     2
        min     r5, r1, r4
        nop     2
        add     wb, wb, r5
        nop     2
        ret
ens_rem_b_first:
        min     r5, r1, r4
        nop     2
        add     wb, wb, r5
        sub     r1, r1, r5
        nop     2
        min     r5, r1, r3
        nop     2
        add     wa, wa, r5
ens_weights_done:
        nop     2
        ret

; WEIGHTED MEAN
; r1 = sum of floor(w g / 2^30) over A and B, with g 64-bit signed.
.results ens_mean, r1
ens_mean:
        mul     r1, wa.lu, ga.hs
        mul     r2, wa.lu, ga.lu
        mul     r3, wb.lu, gb.hs
        mul     r4, wb.lu, gb.lu
        li      r5, EN_HALF             ; rounding of the 2^30 shift
        nop     1
        shl     r1, r1, 2
        add     r2, r2, r5
        shl     r3, r3, 2
        add     r4, r4, r5
        shr     r2, r2, 30
        nop     1
        shr     r4, r4, 30
        add     r1, r1, r2
        nop     1
        add     r3, r3, r4
        nop     2
        add     r1, r1, r3
        nop     2
        ret

; STEP TEST
; r1 = prediction error in 2^-32 ns, r2 = V in 2^-48 ns^2. Returns r1 = 1
; when e^2 > k^2 V, with e taken in 2^-24 ns and clamped to 2^32 - 1.
.results ens_test, r1
ens_test:
        subs    r3, r0, r1
        li      r5, -1
        mulsl   r6, r2.hu, k2.lu, 24
        mul     r7, r2.lu, k2.lu, 8
        max     r1, r1, r3
        shr     r5, r5, 32
        nop     1
        shr     r1, r1, 8
        nop     2
        min     r1, r1, r5
        adds    r6, r6, r7              ; k^2 V, saturated
        nop     1
        mul     r1, r1.lu, r1.lu
        nop     4
        sltu    r1, r6, r1
        nop     2
        ret
