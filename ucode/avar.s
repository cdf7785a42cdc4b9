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
        adds    r53, r32, r13           ; x + x[n-2m]
        adds    r54, r10, r10           ; 2 x[n-m]
        adds    r55, r33, r14
        adds    r56, r11, r11
        adds    r57, r34, r15
        adds    r58, r12, r12
        subs    r53, r53, r54           ; d
        ld      r16, 0(r9)
        subs    r55, r55, r56
        subs    r57, r57, r58
        subs    r54, r0, r53
        ld      r17, 1(r9)
        subs    r56, r0, r55
        subs    r58, r0, r57
        max     r53, r53, r54           ; |d|
        ld      r18, 2(r9)
        max     r55, r55, r56
        max     r57, r57, r58
        min     r53, r53, r26
        ld      r19, 3(r9)
        min     r55, r55, r26
        min     r57, r57, r26
        mul     r53, r53.lu, r53.lu     ; d^2
        ld      r20, 4(r9)
        mul     r55, r55.lu, r55.lu
        mul     r57, r57.lu, r57.lu
        ld      r21, 5(r9)
        add     r16, r16, r53           ; low words
        ld      r22, AV_PAIRS(r9)
        add     r18, r18, r55
        add     r20, r20, r57
        sltu    r53, r16, r53           ; carries
        sltu    r55, r18, r55
        sltu    r57, r20, r57
        add     r17, r17, r53           ; high words
        add     r19, r19, r55
        add     r21, r21, r57
        addi    r22, r22, 1
        st      r32, AV_NEW(r9)         ; after every lag read of the level
        st      r33, AV_NEW+1(r9)
        st      r34, AV_NEW+2(r9)
        st      r16, 0(r9)
        st      r18, 2(r9)
        st      r20, 4(r9)
        st      r17, 1(r9)
        st      r19, 3(r9)
        st      r21, 5(r9)
        sub     r52, r25, r9
        st      r22, AV_PAIRS(r9)
        st      r0, AV_COMMIT(r9)       ; last, it closes the level's writes
        addi    r9, r9, 32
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
        mov     r52, r11
        mov     r53, r10
        add     r30, r30, r31
        mov     r54, r13
        mov     r55, r12
        li      r31, 285
        mov     r56, r15
        mov     r57, r14
        sub     r30, r31, r30           ; base exponent of the pair terms
        call    avar_cvt3
        mov     r16, r52                ; AG
        mov     r17, r54                ; BG
        mov     r18, r56                ; AB

        ; three-cornered hat on twice each source's sum, 128-bit signed
        add     r53, r10, r14           ; A: AG + AB - BG
        add     r55, r12, r14           ; B: BG + AB - AG
        add     r57, r10, r12           ; G: AG + BG - AB
        add     r52, r11, r15
        add     r54, r13, r15
        add     r56, r11, r13
        sltu    r1, r53, r10            ; carries
        sltu    r2, r55, r12
        sltu    r3, r57, r10
        add     r52, r52, r1
        add     r54, r54, r2
        add     r56, r56, r3
        sltu    r1, r53, r12            ; borrows
        sltu    r2, r55, r10
        sltu    r3, r57, r14
        sub     r53, r53, r12
        sub     r55, r55, r10
        sub     r57, r57, r14
        sub     r52, r52, r13
        sub     r54, r54, r11
        sub     r56, r56, r15
        sub     r52, r52, r1
        sub     r54, r54, r2
        sub     r56, r56, r3

        ; only a positive sum converts, anything else gives the floor
        or      r1, r52, r53
        or      r2, r54, r55
        or      r3, r56, r57
        slt     r4, r52, r0
        slt     r5, r54, r0
        slt     r6, r56, r0
        sltu    r1, r0, r1
        sltu    r2, r0, r2
        sltu    r3, r0, r3
        slt     r19, r4, r1             ; nonzero and not negative
        slt     r20, r5, r2
        slt     r21, r6, r3
        addi    r30, r30, -1
        sub     r19, r0, r19
        sub     r20, r0, r20
        sub     r21, r0, r21
        call    avar_cvt3
        and     r52, r52, r19
        and     r54, r54, r20
        and     r56, r56, r21
        max     r52, r52, r28           ; A
        max     r54, r54, r28           ; B
        max     r56, r56, r28           ; G

        ; result words
        shl     r17, r17, 32
        shl     r52, r52, 32
        shl     r56, r56, 32
        or      r16, r16, r17
        or      r18, r18, r52
        or      r54, r54, r56
        st      r16, AV_RESULT(r9)
        st      r18, AV_RESULT+1(r9)
        st      r54, AV_RESULT+2(r9)
        ret

; BINARY32 OF THREE 128-BIT VALUES
; (r52:r53), (r54:r55) and (r56:r57) are three unsigned values, high word
; first. With F = r29 and the base exponent r30 each becomes the binary32 of
; value * F * 2^(base - 318), truncated, in r52, r54 and r56. Zero, and
; anything below the smallest normal, gives 0, anything above the largest
; finite value gives that value. The three run interleaved.
.results avar_cvt3, r52, r54, r56
avar_cvt3:
        clz     r58, r52
        clz     r59, r54
        clz     r60, r56
        li      r7, 64
        nop     2
        sub     r61, r7, r58
        sub     r62, r7, r59
        sub     r63, r7, r60
        shlv    r52, r52, r58
        shlv    r54, r54, r59
        shlv    r56, r56, r60
        shrv    r53, r53, r61
        shrv    r55, r55, r62
        shrv    r57, r57, r63
        or      r52, r52, r53           ; top bits, normalized unless the high word was zero
        or      r54, r54, r55
        or      r56, r56, r57
        clz     r1, r52
        clz     r2, r54
        clz     r3, r56
        shlv    r52, r52, r1
        shlv    r54, r54, r2
        shlv    r56, r56, r3
        add     r58, r58, r1            ; z
        add     r59, r59, r2
        add     r60, r60, r3
        mul     r52, r52.hu, r29.lu     ; P = M_h F
        mul     r54, r54.hu, r29.lu
        mul     r56, r56.hu, r29.lu
        sub     r58, r30, r58           ; base - z
        sub     r59, r30, r59
        sub     r60, r30, r60
        clz     r1, r52
        clz     r2, r54
        clz     r3, r56
        sltu    r4, r0, r52             ; value not zero
        sltu    r5, r0, r54
        sltu    r6, r0, r56
        shlv    r52, r52, r1
        shlv    r54, r54, r2
        shlv    r56, r56, r3
        sub     r58, r58, r1            ; biased exponent
        sub     r59, r59, r2
        sub     r60, r60, r3
        shr     r52, r52, 40            ; 24-bit mantissa
        shr     r54, r54, 40
        shr     r56, r56, 40
        slt     r1, r0, r58
        slt     r2, r0, r59
        slt     r3, r0, r60
        andi    r52, r52, 0x7FFFFF
        andi    r54, r54, 0x7FFFFF
        andi    r56, r56, 0x7FFFFF
        and     r1, r1, r4
        and     r2, r2, r5
        and     r3, r3, r6
        shl     r58, r58, 23
        shl     r59, r59, 23
        shl     r60, r60, 23
        sub     r1, r0, r1              ; keep mask
        sub     r2, r0, r2
        sub     r3, r0, r3
        or      r52, r52, r58
        or      r54, r54, r59
        or      r56, r56, r60
        li      r7, AV_F32_MAX
        and     r52, r52, r1
        and     r54, r54, r2
        and     r56, r56, r3
        min     r52, r52, r7
        min     r54, r54, r7
        min     r56, r56, r7
        ret
