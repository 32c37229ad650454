	.file	"zt_model_servo.c"
	.text
	.globl	zt_servo_model_config
	.type	zt_servo_model_config, @function
zt_servo_model_config:
.LFB1:
	.cfi_startproc
	movsd	.LC0(%rip), %xmm6
	mulsd	%xmm6, %xmm0
	movsd	%xmm0, servo(%rip)
	mulsd	%xmm6, %xmm1
	movsd	%xmm1, 8+servo(%rip)
	movsd	%xmm2, 16+servo(%rip)
	movsd	%xmm3, 24+servo(%rip)
	mulsd	.LC1(%rip), %xmm4
	movsd	%xmm4, 32+servo(%rip)
	testl	%edi, %edi
	movl	$1, %eax
	cmove	%eax, %edi
	movl	%edi, 40+servo(%rip)
	mulsd	.LC1(%rip), %xmm5
	movsd	%xmm5, 48+servo(%rip)
	movl	%esi, 56+servo(%rip)
	ret
	.cfi_endproc
.LFE1:
	.size	zt_servo_model_config, .-zt_servo_model_config
	.globl	zt_servo_model_enable
	.type	zt_servo_model_enable, @function
zt_servo_model_enable:
.LFB2:
	.cfi_startproc
	movq	$0x000000000, 72+servo(%rip)
	movq	$0x000000000, 80+servo(%rip)
	movl	$0, 88+servo(%rip)
	movl	$0, 92+servo(%rip)
	movl	$0, 96+servo(%rip)
	movl	$0, 100+servo(%rip)
	movl	$0, 104+servo(%rip)
	ret
	.cfi_endproc
.LFE2:
	.size	zt_servo_model_enable, .-zt_servo_model_enable
	.globl	zt_servo_model_adjust
	.type	zt_servo_model_adjust, @function
zt_servo_model_adjust:
.LFB3:
	.cfi_startproc
	movsd	%xmm0, 64+servo(%rip)
	movl	$0, 104+servo(%rip)
	ret
	.cfi_endproc
.LFE3:
	.size	zt_servo_model_adjust, .-zt_servo_model_adjust
	.globl	zt_servo_model_rearm
	.type	zt_servo_model_rearm, @function
zt_servo_model_rearm:
.LFB4:
	.cfi_startproc
	movl	$0, 100+servo(%rip)
	ret
	.cfi_endproc
.LFE4:
	.size	zt_servo_model_rearm, .-zt_servo_model_rearm
	.globl	zt_servo_model_update
	.type	zt_servo_model_update, @function
zt_servo_model_update:
.LFB5:
	.cfi_startproc
	movq	%rdi, %r9
	movq	%rsi, %rdi
	movq	%rdx, %rsi
	movq	%rcx, %rax
	movapd	%xmm0, %xmm1
	andpd	.LC3(%rip), %xmm1
	comisd	48+servo(%rip), %xmm1
	jbe	.L23
	cmpl	$0, 100+servo(%rip)
	jne	.L10
	movl	$1, 100+servo(%rip)
	movq	$0x000000000, 72+servo(%rip)
.L10:
	movl	$0, 96+servo(%rip)
	movl	$0, 92+servo(%rip)
	movl	$0, %edx
.L11:
	movsd	72+servo(%rip), %xmm0
	movsd	%xmm0, (%r9)
	movsd	64+servo(%rip), %xmm0
	movsd	%xmm0, (%rdi)
	movl	96+servo(%rip), %ecx
	movl	%ecx, (%rsi)
	movl	100+servo(%rip), %ecx
	movl	%ecx, (%rax)
	movl	104+servo(%rip), %eax
	movl	%eax, (%r8)
	movl	%edx, %eax
	ret
.L23:
	movl	$0, %edx
	cmpl	$0, 100+servo(%rip)
	jne	.L11
	movapd	%xmm0, %xmm4
	mulsd	servo(%rip), %xmm4
	mulsd	8+servo(%rip), %xmm0
	movsd	16+servo(%rip), %xmm3
	movapd	%xmm4, %xmm2
	xorpd	.LC4(%rip), %xmm2
	comisd	%xmm3, %xmm2
	ja	.L18
	comisd	%xmm3, %xmm4
	ja	.L25
.L12:
	movsd	%xmm2, 72+servo(%rip)
	movsd	24+servo(%rip), %xmm2
	movsd	64+servo(%rip), %xmm3
	subsd	%xmm0, %xmm3
	comisd	%xmm2, %xmm3
	ja	.L14
	xorpd	.LC4(%rip), %xmm2
	maxsd	%xmm3, %xmm2
.L14:
	movsd	%xmm2, 64+servo(%rip)
	addl	$1, 104+servo(%rip)
	movsd	32+servo(%rip), %xmm0
	comisd	%xmm1, %xmm0
	jb	.L24
	movl	92+servo(%rip), %edx
	leal	1(%rdx), %ecx
	movl	%ecx, 92+servo(%rip)
	movl	$1, %edx
	cmpl	40+servo(%rip), %ecx
	jl	.L11
	movl	$1, 96+servo(%rip)
	jmp	.L11
.L25:
	xorpd	.LC4(%rip), %xmm3
	movapd	%xmm3, %xmm2
	jmp	.L12
.L18:
	movapd	%xmm3, %xmm2
	jmp	.L12
.L24:
	movl	$0, 92+servo(%rip)
	movl	$0, 96+servo(%rip)
	movl	$1, %edx
	jmp	.L11
	.cfi_endproc
.LFE5:
	.size	zt_servo_model_update, .-zt_servo_model_update
	.globl	zt_servo_model_delay
	.type	zt_servo_model_delay, @function
zt_servo_model_delay:
.LFB6:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	subsd	%xmm1, %xmm0
	addsd	%xmm2, %xmm0
	mulsd	.LC5(%rip), %xmm0
	movq	%xmm0, %rbx
	cmpl	$0, 88+servo(%rip)
	jne	.L29
.L27:
	movq	%rbx, 80+servo(%rip)
	movl	$1, 88+servo(%rip)
	movq	%rbx, %xmm0
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L29:
	.cfi_restore_state
	movq	80+servo(%rip), %rbp
	movl	56+servo(%rip), %edi
	movsd	.LC6(%rip), %xmm0
	call	ldexp@PLT
	movapd	%xmm0, %xmm1
	movq	%rbx, %xmm0
	movq	%rbp, %xmm4
	subsd	%xmm4, %xmm0
	divsd	%xmm1, %xmm0
	movq	%rbp, %xmm3
	addsd	%xmm0, %xmm3
	movq	%xmm3, %rbx
	jmp	.L27
	.cfi_endproc
.LFE6:
	.size	zt_servo_model_delay, .-zt_servo_model_delay
	.globl	zt_servo_loop_start
	.type	zt_servo_loop_start, @function
zt_servo_loop_start:
.LFB7:
	.cfi_startproc
	movsd	%xmm0, loop_offset_ns(%rip)
	movsd	%xmm1, loop_ppm(%rip)
	ret
	.cfi_endproc
.LFE7:
	.size	zt_servo_loop_start, .-zt_servo_loop_start
	.globl	zt_servo_loop_theta
	.type	zt_servo_loop_theta, @function
zt_servo_loop_theta:
.LFB8:
	.cfi_startproc
	movsd	.LC1(%rip), %xmm0
	mulsd	loop_offset_ns(%rip), %xmm0
	ret
	.cfi_endproc
.LFE8:
	.size	zt_servo_loop_theta, .-zt_servo_loop_theta
	.globl	zt_servo_loop_advance
	.type	zt_servo_loop_advance, @function
zt_servo_loop_advance:
.LFB9:
	.cfi_startproc
	subq	$24, %rsp
	.cfi_def_cfa_offset 32
	movsd	%xmm0, 8(%rsp)
	movsd	64+servo(%rip), %xmm0
	addsd	72+servo(%rip), %xmm0
	movl	$-32, %edi
	call	ldexp@PLT
	movsd	.LC7(%rip), %xmm1
	mulsd	loop_ppm(%rip), %xmm1
	mulsd	.LC8(%rip), %xmm1
	subsd	%xmm1, %xmm0
	mulsd	8(%rsp), %xmm0
	addsd	loop_offset_ns(%rip), %xmm0
	movsd	%xmm0, loop_offset_ns(%rip)
	addq	$24, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE9:
	.size	zt_servo_loop_advance, .-zt_servo_loop_advance
	.globl	zt_servo_loop_step_rate
	.type	zt_servo_loop_step_rate, @function
zt_servo_loop_step_rate:
.LFB10:
	.cfi_startproc
	movsd	%xmm0, loop_ppm(%rip)
	ret
	.cfi_endproc
.LFE10:
	.size	zt_servo_loop_step_rate, .-zt_servo_loop_step_rate
	.globl	zt_pdly_filter
	.type	zt_pdly_filter, @function
zt_pdly_filter:
.LFB11:
	.cfi_startproc
	subq	$24, %rsp
	.cfi_def_cfa_offset 32
	movsd	%xmm0, 8(%rsp)
	movsd	%xmm1, (%rsp)
	testl	%edi, %edi
	je	.L39
.L36:
	movsd	(%rsp), %xmm0
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L39:
	.cfi_restore_state
	movl	%esi, %edi
	movsd	.LC6(%rip), %xmm0
	call	ldexp@PLT
	movapd	%xmm0, %xmm1
	movsd	(%rsp), %xmm5
	subsd	8(%rsp), %xmm5
	movapd	%xmm5, %xmm0
	divsd	%xmm1, %xmm0
	movapd	%xmm0, %xmm3
	movsd	.LC10(%rip), %xmm2
	movapd	%xmm0, %xmm1
	andpd	%xmm2, %xmm1
	movsd	.LC9(%rip), %xmm4
	ucomisd	%xmm1, %xmm4
	jbe	.L37
	cvttsd2siq	%xmm0, %rax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	movapd	%xmm1, %xmm3
	cmpnlesd	%xmm0, %xmm3
	movsd	.LC6(%rip), %xmm4
	andpd	%xmm4, %xmm3
	subsd	%xmm3, %xmm1
	andnpd	%xmm0, %xmm2
	movapd	%xmm1, %xmm3
	orpd	%xmm2, %xmm3
.L37:
	addsd	8(%rsp), %xmm3
	movsd	%xmm3, (%rsp)
	jmp	.L36
	.cfi_endproc
.LFE11:
	.size	zt_pdly_filter, .-zt_pdly_filter
	.globl	zt_local_pcap
	.type	zt_local_pcap, @function
zt_local_pcap:
.LFB12:
	.cfi_startproc
	pushq	%r15
	.cfi_def_cfa_offset 16
	.cfi_offset 15, -16
	pushq	%r14
	.cfi_def_cfa_offset 24
	.cfi_offset 14, -24
	pushq	%r13
	.cfi_def_cfa_offset 32
	.cfi_offset 13, -32
	pushq	%r12
	.cfi_def_cfa_offset 40
	.cfi_offset 12, -40
	pushq	%rbp
	.cfi_def_cfa_offset 48
	.cfi_offset 6, -48
	pushq	%rbx
	.cfi_def_cfa_offset 56
	.cfi_offset 3, -56
	subq	$8, %rsp
	.cfi_def_cfa_offset 64
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movq	%rdx, %r12
	movl	%ecx, %r13d
	movl	%r8d, %r14d
	movl	%r9d, %r15d
	call	zt_ptp_pcap_handle@PLT
	testl	%eax, %eax
	js	.L40
	movl	%eax, %edi
	cmpl	$1, 64(%rsp)
	sbbl	%eax, %eax
	andl	$2, %eax
	addl	$1, %eax
	pushq	$0
	.cfi_def_cfa_offset 72
	movl	96(%rsp), %edx
	pushq	%rdx
	.cfi_def_cfa_offset 80
	pushq	96(%rsp)
	.cfi_def_cfa_offset 88
	pushq	96(%rsp)
	.cfi_def_cfa_offset 96
	pushq	%rax
	.cfi_def_cfa_offset 104
	pushq	%r15
	.cfi_def_cfa_offset 112
	movl	%r14d, %r9d
	movl	%r13d, %r8d
	movq	%r12, %rcx
	movl	%ebp, %edx
	movq	%rbx, %rsi
	call	zt_pcap_write@PLT
	addq	$48, %rsp
	.cfi_def_cfa_offset 64
.L40:
	addq	$8, %rsp
	.cfi_def_cfa_offset 56
	popq	%rbx
	.cfi_def_cfa_offset 48
	popq	%rbp
	.cfi_def_cfa_offset 40
	popq	%r12
	.cfi_def_cfa_offset 32
	popq	%r13
	.cfi_def_cfa_offset 24
	popq	%r14
	.cfi_def_cfa_offset 16
	popq	%r15
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE12:
	.size	zt_local_pcap, .-zt_local_pcap
	.local	loop_ppm
	.comm	loop_ppm,8,8
	.local	loop_offset_ns
	.comm	loop_offset_ns,8,8
	.local	servo
	.comm	servo,112,32
	.section	.rodata.cst8,"aM",@progbits,8
	.align 8
.LC0:
	.long	0
	.long	1047527424
	.align 8
.LC1:
	.long	0
	.long	1089470464
	.section	.rodata.cst16,"aM",@progbits,16
	.align 16
.LC3:
	.long	-1
	.long	2147483647
	.long	0
	.long	0
	.align 16
.LC4:
	.long	0
	.long	-2147483648
	.long	0
	.long	0
	.section	.rodata.cst8
	.align 8
.LC5:
	.long	0
	.long	1071644672
	.align 8
.LC6:
	.long	0
	.long	1072693248
	.align 8
.LC7:
	.long	0
	.long	1076887552
	.align 8
.LC8:
	.long	-1598689907
	.long	1051772663
	.align 8
.LC9:
	.long	0
	.long	1127219200
	.set	.LC10,.LC3
	.ident	"GCC: (Debian 12.4.0-5) 12.4.0"
	.section	.note.GNU-stack,"",@progbits
