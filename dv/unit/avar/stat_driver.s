; Epoch program of the Allan and ensemble unit tests. The testbench stands
; in for the phase measurement and the servo words that the sections read.
.equ    TB_VALID, 0x080
.equ    TB_X_AG, 0x081
.equ    TB_X_BG, 0x082
.equ    TB_X_AB, 0x083

start:
        ld      r32, TB_X_AG
        ld      r33, TB_X_BG
        ld      r34, TB_X_AB
        ld      r35, TB_VALID
        nop     4
        call    avar_epoch
        call    ens_epoch
        end
