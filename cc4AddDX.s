	.file	"zt_model_gcl.c"
	.text
	.type	floor_div, @function
floor_div:
.LFB22:
	.cfi_startproc
	movq	%rdi, %rax
	cqto
	idivq	%rsi
	movq	%rax, %rcx
	testq	%rdx, %rdx
	je	.L1
	subq	$1, %rax
	xorq	%rsi, %rdi
	cmovs	%rax, %rcx
.L1:
	movq	%rcx, %rax
	ret
	.cfi_endproc
.LFE22:
	.size	floor_div, .-floor_div
	.type	tod_of, @function
tod_of:
.LFB34:
	.cfi_startproc
	testl	%esi, %esi
	js	.L12
.L4:
	cmpl	$0, 1094944+gcl(%rip)
	je	.L13
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movslq	%esi, %rsi
	addq	$68370, %rsi
	salq	$4, %rsi
	leaq	gcl(%rip), %rax
	addq	%rsi, %rax
	movq	8(%rax), %rbx
	subq	(%rax), %rdi
	movl	$1000000, %esi
	call	floor_div
	addq	%rbx, %rax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
.L12:
	.cfi_restore 3
	movl	1094944+gcl(%rip), %edx
	leal	-1(%rdx), %esi
	testl	%esi, %esi
	jle	.L4
	movslq	%edx, %rdx
	addq	$68369, %rdx
	salq	$4, %rdx
	leaq	gcl(%rip), %rax
	addq	%rax, %rdx
.L5:
	cmpq	%rdi, (%rdx)
	jle	.L4
	subq	$16, %rdx
	subl	$1, %esi
	jne	.L5
	jmp	.L4
.L13:
	movabsq	$4835703278458516699, %rdx
	movq	%rdi, %rax
	imulq	%rdx
	movq	%rdx, %rax
	sarq	$18, %rax
	sarq	$63, %rdi
	subq	%rdi, %rax
	ret
	.cfi_endproc
.LFE34:
	.size	tod_of, .-tod_of
	.type	list_state, @function
list_state:
.LFB36:
	.cfi_startproc
	movq	%rdi, %r8
	movl	2048(%rdi), %r9d
	testl	%r9d, %r9d
	jle	.L15
	movslq	%r9d, %r9
	movl	$0, %eax
	movl	$0, %edi
	jmp	.L19
.L22:
	movq	2064(%r8), %rcx
	cmpq	%rdi, %rcx
	cmovg	%rdi, %rcx
	movq	%rcx, (%rdx)
	cltq
	movzbl	(%r8,%rax,8), %edx
	jmp	.L14
.L16:
	addq	$1, %rax
	cmpq	%r9, %rax
	je	.L15
.L19:
	movl	4(%r8,%rax,8), %ecx
	testl	%ecx, %ecx
	je	.L16
	movl	%ecx, %ecx
	addq	%rcx, %rdi
	cmpq	%rsi, %rdi
	jg	.L22
	cmpq	%rdi, 2064(%r8)
	jg	.L16
.L15:
	movq	2064(%r8), %rax
	movq	%rax, (%rdx)
	movl	2048(%r8), %eax
	movl	$-1, %edx
	testl	%eax, %eax
	jle	.L14
	subl	$1, %eax
	cltq
	movzbl	(%r8,%rax,8), %edx
.L14:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE36:
	.size	list_state, .-list_state
	.type	gates_at, @function
gates_at:
.LFB38:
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
	subq	$48, %rsp
	.cfi_def_cfa_offset 104
	movl	%edi, %r14d
	movq	%rsi, %r12
	movq	%rdx, (%rsp)
	movslq	%edi, %rdx
	leaq	gcl(%rip), %rax
	movl	1093888(%rax,%rdx,4), %ecx
	movl	%ecx, %ebx
	subl	$1, %ebx
	js	.L24
	imulq	$134656, %rdx, %rsi
	movslq	%ecx, %rax
	imulq	$2104, %rax, %rax
	leaq	16616(%rsi,%rax), %rax
	leaq	gcl(%rip), %rdx
	addq	%rdx, %rax
	movabsq	$-9223372036854775808, %rdx
	jmp	.L28
.L25:
	subl	$1, %ebx
	subq	$2104, %rax
	cmpl	$-1, %ebx
	je	.L44
.L28:
	movq	8(%rax), %rbp
	cmpq	%rdx, %rbp
	je	.L25
	movq	(%rax), %r13
	cmpq	%r12, %r13
	jg	.L25
	movslq	%ebx, %rax
	imulq	$2104, %rax, %rax
	leaq	16640(%rsi,%rax), %r15
	leaq	gcl(%rip), %rax
	addq	%rax, %r15
	cmpq	%r12, %rbp
	jle	.L45
	movq	2056(%r15), %rcx
	movq	2064(%r15), %rsi
	movq	%r12, %rdi
	movq	%rcx, 8(%rsp)
	subq	%rcx, %rdi
	movq	%rsi, 16(%rsp)
	call	floor_div
	movq	16(%rsp), %rsi
	imulq	%rsi, %rax
	movq	8(%rsp), %rcx
	addq	%rcx, %rax
	movq	%rax, 24(%rsp)
	movabsq	$9223372036854775807, %rax
	cmpq	%rax, %rbp
	je	.L33
	movslq	%ebx, %rax
	movslq	%r14d, %rdx
	imulq	$2104, %rax, %rax
	imulq	$134656, %rdx, %rdx
	addq	%rdx, %rax
	leaq	gcl(%rip), %rdx
	movq	18736(%rdx,%rax), %rax
	testq	%rax, %rax
	jle	.L33
	movq	%rbp, %rdx
	subq	%rax, %rdx
	movq	%rcx, %rdi
	subq	%rdx, %rdi
	call	floor_div
	movq	16(%rsp), %rdx
	imulq	%rax, %rdx
	movq	8(%rsp), %rax
	subq	%rdx, %rax
	cmpq	%rax, %r13
	setl	%cl
	cmpq	%rax, %rbp
	setg	%dl
	testb	%dl, %cl
	je	.L33
	cmpq	%rax, %r12
	jge	.L46
.L33:
	leaq	40(%rsp), %rdx
	movq	%r12, %rsi
	movq	24(%rsp), %rbp
	subq	%rbp, %rsi
	movq	%r15, %rdi
	call	list_state
	movl	%eax, %edx
	movq	%rbp, %rcx
	addq	40(%rsp), %rcx
	movq	(%rsp), %rdi
	movq	%rcx, (%rdi)
	movslq	%ebx, %rax
	movslq	%r14d, %r14
	imulq	$2104, %rax, %rax
	imulq	$134656, %r14, %r14
	addq	%r14, %rax
	leaq	gcl(%rip), %rsi
	movq	18728(%rsi,%rax), %rax
	cmpq	%rcx, %rax
	cmovg	%rcx, %rax
	movq	%rax, (%rdi)
.L23:
	movl	%edx, %eax
	addq	$48, %rsp
	.cfi_remember_state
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
.L44:
	.cfi_restore_state
	movq	(%rsp), %rax
	movabsq	$9223372036854775807, %rdi
	movq	%rdi, (%rax)
	testl	%ecx, %ecx
	jle	.L36
	movl	$0, %r15d
.L34:
	movslq	%r14d, %r14
	imulq	$134656, %r14, %r14
	leaq	gcl(%rip), %rax
	leaq	18720(%rax,%r14), %rax
	movl	$0, %edx
	movabsq	$-9223372036854775808, %rdi
	jmp	.L32
.L30:
	addl	$1, %edx
	addq	$2104, %rax
	cmpl	%edx, %ecx
	jle	.L31
.L32:
	cmpq	%rdi, 8(%rax)
	je	.L30
	movq	(%rax), %rsi
	cmpq	%r12, %rsi
	jle	.L30
	movq	(%rsp), %rax
	movq	%rsi, (%rax)
.L31:
	movl	$-1, %edx
	testq	%r15, %r15
	je	.L23
.L35:
	movl	$-1, %edx
	cmpq	%r12, 2088(%r15)
	jg	.L23
	movq	(%rsp), %rax
	movabsq	$9223372036854775807, %rcx
	movq	%rcx, (%rax)
	jmp	.L23
.L46:
	movq	(%rsp), %rax
	movq	%rbp, (%rax)
	leaq	32(%rsp), %rcx
	movslq	%ebx, %rax
	movslq	%r14d, %rdx
	imulq	$2104, %rax, %rax
	imulq	$134656, %rdx, %rdx
	addq	%rdx, %rax
	leaq	gcl(%rip), %rdx
	movq	18704(%rdx,%rax), %rsi
	subq	$1, %rsi
	movq	%rcx, %rdx
	movq	%r15, %rdi
	call	list_state
	movl	%eax, %edx
	jmp	.L23
.L36:
	movl	$-1, %edx
	jmp	.L23
.L24:
	movq	(%rsp), %rax
	movabsq	$9223372036854775807, %rdi
	movq	%rdi, (%rax)
	movl	$0, %r15d
	movl	$-1, %edx
	testl	%ecx, %ecx
	jg	.L34
	jmp	.L23
.L45:
	movq	(%rsp), %rax
	movabsq	$9223372036854775807, %rdi
	movq	%rdi, (%rax)
	testl	%ecx, %ecx
	jg	.L34
	jmp	.L35
	.cfi_endproc
.LFE38:
	.size	gates_at, .-gates_at
	.type	cbs_advance, @function
cbs_advance:
.LFB44:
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
	subq	$16, %rsp
	.cfi_def_cfa_offset 72
	movq	%rdx, %r12
	movq	%rcx, %rbp
	movq	32(%rdx), %rbx
	cmpq	%rcx, %rbx
	jge	.L48
	movl	%edi, %r13d
	movl	$1, %r14d
	movl	%esi, %ecx
	sall	%cl, %r14d
	leaq	8(%rsp), %r15
	jmp	.L51
.L48:
	movq	%rbp, 32(%r12)
	addq	$16, %rsp
	.cfi_remember_state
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
.L49:
	.cfi_restore_state
	movzbl	%al, %eax
	testl	%r14d, %eax
	je	.L48
	movq	%rbp, %rdx
.L52:
	movq	%rdx, %rax
	subq	%rbx, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	mulsd	.LC0(%rip), %xmm0
	mulsd	.LC1(%rip), %xmm0
	pxor	%xmm1, %xmm1
	cvtsi2sdq	8(%r12), %xmm1
	mulsd	%xmm1, %xmm0
	addsd	24(%r12), %xmm0
	movsd	%xmm0, 24(%r12)
	movq	%rdx, %rbx
.L50:
	cmpq	%rbx, %rbp
	jle	.L48
.L51:
	movq	%r15, %rdx
	movq	%rbx, %rsi
	movl	%r13d, %edi
	call	gates_at
	movq	8(%rsp), %rdx
	cmpq	%rdx, %rbp
	cmovle	%rbp, %rdx
	cmpq	%rbx, %rdx
	jle	.L49
	movzbl	%al, %eax
	testl	%r14d, %eax
	jne	.L52
	movq	%rdx, %rbx
	jmp	.L50
	.cfi_endproc
.LFE44:
	.size	cbs_advance, .-cbs_advance
	.globl	zt_gcl_model_reset
	.type	zt_gcl_model_reset, @function
zt_gcl_model_reset:
.LFB24:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	movl	$1098832, %edx
	movl	$0, %esi
	leaq	gcl(%rip), %rdi
	call	memset@PLT
	movabsq	$9223372036854775807, %rax
	movq	%rax, 1098304+gcl(%rip)
	movq	%rax, 1098312+gcl(%rip)
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE24:
	.size	zt_gcl_model_reset, .-zt_gcl_model_reset
	.globl	zt_gcl_model_entry
	.type	zt_gcl_model_entry, @function
zt_gcl_model_entry:
.LFB25:
	.cfi_startproc
	cmpl	$7, %edi
	ja	.L61
	cmpl	$255, %esi
	ja	.L61
	leaq	gcl(%rip), %r8
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	movq	%rdi, %rax
	salq	$6, %rax
	leaq	(%rax,%rdi), %r9
	leaq	(%rsi,%r9,4), %r9
	movb	%dl, (%r8,%r9,8)
	movl	%ec