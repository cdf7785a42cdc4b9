; INPUT WORDS
        .equ    LS_GREF_STATUS, 0x040
        .equ    LS_GREF_OFFSET, 0x041
        .equ    LS_GREF_RESIDUAL, 0x042
        .equ    LS_GREF_PREDICTED, 0x043
        .equ    LS_PM_VALID, 0x080
        .equ    LS_PM_X_AG, 0x081
        .equ    LS_PM_X_AB, 0x082
        .equ    LS_PM_X_BG, 0x083
        .equ    LS_PM_E_T, 0x084
        .equ    LS_SRV_EPOCH, 0x140
        .equ    LS_SRV_LOOP, 0x100

        .default avar_epoch, avar_none
        .default ens_epoch, ens_single

; EPOCH PROGRAM
; The inputs stay in r32 to r39 for every section.
start:
        ld      r8, LS_SRV_LOOP
        nop     4
        shr     r8, r8, 20              ; servo state ready
        nop     2
        bnez    r8, inputs
        call    servo_init
inputs:
        ld      r32, LS_PM_X_AG
        ld      r33, LS_PM_X_BG
        ld      r34, LS_PM_X_AB
        ld      r8, LS_PM_VALID
        ld      r9, LS_GREF_STATUS
        ld      r37, LS_GREF_RESIDUAL
        ld      r38, LS_PM_E_T
        ld      r39, LS_SRV_EPOCH
        ld      r10, LS_GREF_OFFSET

        ; validity, from the pm flags (AG, AB, BG, e_T, AG origin) and the
        ; gref status
        andi    r11, r8, 0x9            ; x_AG and e_T keep their bits
        shr     r12, r8, 1
        shl     r13, r8, 1
        andi    r36, r9, 0x3            ; mode
        shr     r14, r9, 2
        andi    r12, r12, 0x2           ; x_BG to bit 1
        andi    r13, r13, 0x24          ; x_AB to bit 2, x_AG origin to bit 5
        andi    r14, r14, 0x1
        or      r11, r11, r12
        addi    r39, r39, 1
        shl     r14, r14, 4             ; e to bit 4
        or      r11, r11, r13
        nop     1
        st      r39, LS_SRV_EPOCH
        or      r35, r11, r14

        ; the gate of the next pulse is centred on this epoch's offset
        beqz    r14, no_prediction
        st      r10, LS_GREF_PREDICTED
no_prediction:
        call    avar_epoch
        call    ens_epoch
        call    servo
        end

; FALLBACKS
; Without the Allan section there is nothing to do. Without the ensemble
; section the ensemble is A alone, with the DAC steering fed forward: A runs
; at f_A = g (D - D_base) against the ensemble, and the ensemble time is A's
; time less the phase that f_A has built up.
avar_none:
        ret

        .equ    LS_SRV_EFC_GAIN, 0x101
        .equ    LS_SRV_DAC_BASE, 0x104
        .equ    LS_SRV_INTERVAL, 0x107
        .equ    LS_ENS_Q, 0x150
        .equ    LS_ENS_OPEN_PHASE, 0x151
        .equ    LS_SRV_D_PREV, 0x141

; The phase of an interval is formed in the run that opens it, with the
; interval in force from that tick, and added to Q by the next run, so that
; a change of the interval at the next tick leaves it alone.
        .results ens_single, r40, r41, r42
ens_single:
        ld      r9, LS_SRV_INTERVAL
        ld      r10, LS_SRV_EFC_GAIN
        ld      r11, LS_SRV_D_PREV
        ld      r12, LS_SRV_DAC_BASE
        ld      r13, LS_ENS_Q
        ld      r14, LS_ENS_OPEN_PHASE
        li      r3, 1000
        nop     1
        sub     r11, r11, r12           ; D in force less D_base
        mul     r2, r9.lu, r3.lu        ; interval in ns
        add     r13, r13, r14           ; close the last interval
        mul     r42, r11.ls, r10.lu     ; f_A = g (D - D_base)
        mul     r1, r11.ls, r10.lu      ; f_A again, for mulhi
        li      r3, 32
        sar     r15, r13, 16
        andi    r41, r35, 1
        st      r13, LS_ENS_Q
        sub     r40, r32, r15
        call    mulhi                   ; phase of the open interval, 2^-32 ns
        st      r1, LS_ENS_OPEN_PHASE
        ret
