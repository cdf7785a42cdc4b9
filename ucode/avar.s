; ALLAN ESTIMATOR
; Word addresses of skd_avar and the layout of a level block.
.equ    AV_STATE, 0x301
.equ    AV_VALID, 0x302
.equ    AV_FLOOR, 0x303
.equ    AV_INTERVAL, 0x304
.equ    AV_CACHE_INTERVAL, 0x305
.equ    AV_CACHE_SCALE, 0x306
.equ    AV_CACHE_SHIFT, 0x307
.equ    AV_LEVELS, 0x400
.equ    AV_PAIRS, 6
.equ    AV_COMMIT, 7
.equ    AV_LAG1, 8
.equ    AV_LAG2, 11
.equ    AV_NEW, 16
.equ    AV_RESULT, 24
.equ    AV_F32_MAX, 0x7F7FFFFF

; EPOCH ENTRY
; Updates every level due this epoch, then finalizes level 0 and the level
; in rotation. Inputs r32 to r35 as the main program leaves them.
avar_epoch:
        st      r35, AV_VALID
        ld      r8, AV_STATE
        ld      r48, AV_INTERVAL
        ld      r49, AV_CACHE_INTERVAL
        ld      r50, AV_CACHE_SCALE
        ld      r51, AV_CACHE_SHIFT
        li      r26, -1
        li      r9, AV_LEVELS
        nop
        shr     r26, r26, 32            ; 2^32 - 1, the clamp of |d|
        shr     r25, r8, 8
        andi    r27, r8, 31             ; level in rotation
        nop
        andi    r25, r25, 31            ; last level due
        sub     r52, r48, r49
        nop     2
        shl     r25, r25, 5
        nop     2
        addi    r25, r25, AV_LEVELS     ; block of the last level due
        beqz    r52, avar_update

; SCALE
; 1/I^2 in ns^-2 as yq * 2^-sq, kept with the interval it belongs to.
avar_scale:
        li      r53, 1000
        max     r1, r48, r0
        nop     2
        bnez    r1, avar_scale_known
        li      r1, 1                   ; no interval yet, any nonzero scale
avar_scale_known:
        nop     2
        mul     r1, r1.lu, r53.lu       ; I in ns
        nop     4
        mul     r1, r1.lu, r1.lu        ; I^2
        nop     4
        call    recip
        st      r48, AV_CACHE_INTERVAL
        st      r1, AV_CACHE_SCALE
        st      r2, AV_CACHE_SHIFT
        mov     r50, r1
        mov     r51, r2
        nop     2

; ALLAN UPDATES
; Per level and series, d = x - 2 x[n-m] + x[n-2m], |d| clamped to 2^32 - 1,
; and the 128-bit sum gains d^2. The unit drops the sum and count writes of a
; level whose pair does not count, so the code runs the same on every pair.
avar_update:
        ld      r10, AV_LAG1(r9)
        ld      r13, AV_LAG2(r9)
        ld      r11, AV_LAG1+1(r9)
        ld      r14, AV_LAG2+1(r9)
        ld      r12, AV_LAG1+2(r9)
        ld      r15, AV_LAG2+2(r9)
        ld      r16, 0(r9)
        ld      r17, 1(r9)
        ld      r18, 2(r9)
        ld      r19, 3(r9)
        ld      r20, 4(r9)
        ld      r21, 5(r9)
        adds    r53, r32, r13           ; x + x[n-2m]
        adds    r54, r10, r10           ; 2 x[n-m]
        adds    r55, r33, r14
        adds    r56, r11, r11
        adds    r57, r34, r15
        adds    r58, r12, r12
        subs    r53, r53, r54           ; d
        ld      r22, AV_PAIRS(r9)
        subs    r55, r55, r56
        subs    r57, r57, r58
        subs    r54, r0, r53
        st      r32, AV_NEW(r9)
        subs    r56, r0, r55
        subs    r58, r0, r57
        max     r53, r53, r54           ; |d|
        st      r33, AV_NEW+1(r9)
        max     r55, r55, r56
        max     r57, r57, r58
        min     r53, r53, r26
        st      r34, AV_NEW+2(r9)
        min     r55, r55, r26
        min     r57, r57, r26
        mul     r53, r53.lu, r53.lu     ; d^2
        addi    r22, r22, 1
        mul     r55, r55.lu, r55.lu
        mul     r57, r57.lu, r57.lu
        nop     2
        st      r22, AV_PAIRS(r9)
        addc    r16, r16, r53
        nop     2
        adc     r17, r17, r0
        addc    r18, r18, r55
        nop     2
        adc     r19, r19, r0
        addc    r20, r20, r57
        st      r16, 0(r9)
        nop
        adc     r21, r21, r0
        st      r18, 2(r9)
        st      r17, 1(r9)
        st      r19, 3(r9)
        st      r20, 4(r9)
        st      r21, 5(r9)
        st      r0, AV_COMMIT(r9)
        sub     r52, r25, r9
        addi    r9, r9, 32
        nop
        bgtz    r52, avar_update

; FINALIZES
        li      r9, AV_LEVELS
        li      r8, 0
        call    avar_final
        shl     r9, r27, 5
        mov     r8, r27
        nop     2
        addi    r9, r9, AV_LEVELS
        nop     2
        call    avar_final
        ret

; FINALIZE ONE LEVEL
; r8 = level k, r9 = its block. Pair variances S / (2 N tau^2) and the
; three-cornered hat on the same sums, as binary32 words.
avar_final:
        ld      r1, AV_PAIRS(r9)
        ld      r10, 0(r9)
        ld      r11, 1(r9)
        ld      r12, 2(r9)
        ld      r13, 3(r9)
        ld      r14, 4(r9)
        ld      r15, 5(r9)
        ld      r28, AV_FLOOR
        nop
        st      r1, AV_RESULT+3(r9)
        bnez    r1, avar_final_pairs
        st      r0, AV_RESULT(r9)
        st      r0, AV_RESULT+1(r9)
        st      r0, AV_RESULT+2(r9)
        ret
avar_final_pairs:
        call    recip                   ; 1/N = yn * 2^-sn
        mul     r29, r1.lu, r50.lu, 32  ; F = yn yq / 2^32
        add     r30, r2, r51            ; sn + sq
        shl     r31, r8, 1              ; 2 k
        nop     2
        add     r30, r30, r31
        li      r31, 285
        nop     2
        sub     r30, r31, r30           ; base exponent of the pair terms

        ; pair variances
        mov     r1, r11
        mov     r2, r10
        call    avar_cvt
        mov     r16, r1                 ; AG
        mov     r1, r13
        mov     r2, r12
        call    avar_cvt
        mov     r17, r1                 ; BG
        mov     r1, r15
        mov     r2, r14
        call    avar_cvt
        mov     r18, r1                 ; AB

        ; three-cornered hat, twice each source's sum
        addi    r30, r30, -1
        addc    r2, r10, r14            ; AG + AB - BG
        nop     2
        adc     r1, r11, r15
        subc    r2, r2, r12
        nop     2
        sbc     r1, r1, r13
        nop     2
        call    avar_hat
        mov     r19, r1                 ; A
        addc    r2, r12, r14            ; BG + AB - AG
        nop     2
        adc     r1, r13, r15
        subc    r2, r2, r10
        nop     2
        sbc     r1, r1, r11
        nop     2
        call    avar_hat
        mov     r20, r1                 ; B
        addc    r2, r10, r12            ; AG + BG - AB
        nop     2
        adc     r1, r11, r13
        subc    r2, r2, r14
        nop     2
        sbc     r1, r1, r15
        nop     2
        call    avar_hat
        shl     r21, r1, 32             ; G

        ; result words
        shl     r17, r17, 32
        shl     r19, r19, 32
        nop
        or      r21, r21, r20
        or      r16, r16, r17
        or      r18, r18, r19
        st      r21, AV_RESULT+2(r9)
        nop
        st      r16, AV_RESULT(r9)
        st      r18, AV_RESULT+1(r9)
        ret

; HAT TERM
; r1:r2 = signed 128-bit twice a source's sum. A result at or below the
; floor, or a sum at or below zero, gives the floor.
avar_hat:
        or      r3, r1, r2
        nop     2
        bltz    r1, avar_hat_floor
        beqz    r3, avar_hat_floor
        call    avar_cvt
        max     r1, r1, r28
        nop     2
        ret
avar_hat_floor:
        mov     r1, r28
        nop     2
        ret

; BINARY32 FROM A 128-BIT SUM
; r1:r2 = V (unsigned, nonzero), r29 = F, r30 = base exponent. Returns
; r1 = binary32 of V * F * 2^(base - 318 + ...), truncated, see the notes.
avar_cvt:
        clz     r3, r1
        clz     r4, r2
        li      r6, 64
        nop
        beqz    r1, avar_cvt_low
        sub     r5, r6, r3              ; 64 - z
        shlv    r1, r1, r3
        nop
        shrv    r2, r2, r5
        nop     2
        or      r1, r1, r2              ; top 64 bits
        br      avar_cvt_mantissa
avar_cvt_low:
        shlv    r1, r2, r4
        add     r3, r4, r6              ; z = 64 + clz(lo)
        nop     1
avar_cvt_mantissa:
        mul     r1, r1.hu, r29.lu       ; P = M_h F
        sub     r7, r30, r3             ; base - z
        li      r6, 255
        nop     2
        clz     r4, r1
        nop     2
        shlv    r1, r1, r4
        sub     r7, r7, r4              ; biased exponent
        nop     1
        shr     r1, r1, 40              ; 24-bit mantissa
        slt     r5, r7, r6
        nop     1
        andi    r1, r1, 0x7FFFFF
        blez    r7, avar_cvt_zero
        beqz    r5, avar_cvt_huge
        shl     r7, r7, 23
        nop     2
        or      r1, r1, r7
        nop     2
        ret
avar_cvt_zero:
        li      r1, 0
        nop     2
        ret
avar_cvt_huge:
        li      r1, AV_F32_MAX
        nop     2
        ret
