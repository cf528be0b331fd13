# Start code for the trace kernels

    .section .text.start
    .globl _start
_start:
    # Set the stack and run the kernel
    la sp, stack_top
    call main

    # Exit through the Linux system call
    li a7, 93
    ecall

    .bss
    .align 4
    .space 16384
stack_top:
