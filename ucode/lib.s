; RECIPROCAL
; In r1 = x, unsigned and nonzero. Out r1 = y and r2 = s with
; 1/x = y * 2^-s, 2^31 <= y <= 2^32 - 1. Two Newton-Raphson steps on the
; top 32 bits x_h of the normalized x, each y += y * (2^63 - x_h y) / 2^63.
        .results recip, r1, r2
recip:
        clz     r2, r1
        li      r6, 1
        li      r7, -1
        shlv    r3, r1, r2              ; x normalized
        li      r1, 95
        shl     r6, r6, 39
        rseed   r4, r3
        shr     r7, r7, 32              ; 2^32 - 1
        sub     r2, r1, r2              ; s = 95 - clz(x)
        mul     r5, r3.hu, r4.lu, 24
        nop     4
        sub     r5, r6, r5              ; (2^63 - x_h y) / 2^24
        nop     2
        mul     r5, r4.lu, r5.ls, 39
        nop     4
        add     r4, r4, r5
        nop     2
        mul     r5, r3.hu, r4.lu, 24
        nop     4
        sub     r5, r6, r5
        nop     2
        mul     r5, r4.lu, r5.ls, 39
        nop     4
        add     r4, r4, r5
        nop     2
        min     r1, r4, r7              ; y = 2^32 only when x_h = 2^31
        ret

; MULTIPLY HIGH
; In r1 = x (signed), r2 = y (unsigned, bits 31:0), r3 = k (32 to 95).
; Out r1 = floor(x * y / 2^k), exact.
        .results mulhi, r1
mulhi:
        mul     r4, r1.lu, r2.lu, 32
        mul     r5, r1.hs, r2.lu
        addi    r6, r3, -32
        nop     3
        add     r4, r4, r5              ; floor(x * y / 2^32)
        nop     2
        sarv    r1, r4, r6
        ret
