	.file	"lzf_macro.c"
	.text
	.type	splitmix, @function
splitmix:
.LFB11:
	.cfi_startproc
	movabsq	$-7046029254386353131, %rax
	addq	%rdi, %rax
	movq	%rax, %rdi
	shrq	$30, %rdi
	xorq	%rax, %rdi
	movabsq	$-4658895280553007687, %rax
	imulq	%rax, %rdi
	movq	%rdi, %rdx
	shrq	$27, %rdx
	xorq	%rdi, %rdx
	movabsq	$-7723592293110705685, %rax
	imulq	%rax, %rdx
	movq	%rdx, %rax
	shrq	$31, %rax
	xorq	%rdx, %rax
	ret
	.cfi_endproc
.LFE11:
	.size	splitmix, .-splitmix
	.type	hash5, @function
hash5:
.LFB12:
	.cfi_startproc
	pushq	%r13
	.cfi_def_cfa_offset 16
	.cfi_offset 13, -16
	pushq	%r12
	.cfi_def_cfa_offset 24
	.cfi_offset 12, -24
	pushq	%rbp
	.cfi_def_cfa_offset 32
	.cfi_offset 6, -32
	pushq	%rbx
	.cfi_def_cfa_offset 40
	.cfi_offset 3, -40
	movq	%rsi, %r13
	movq	%rdx, %r12
	movq	%rcx, %rbp
	movq	%r8, %rbx
	call	splitmix
	xorq	%r13, %rax
	movq	%rax, %rdi
	call	splitmix
	xorq	%r12, %rax
	movq	%rax, %rdi
	call	splitmix
	xorq	%rbp, %rax
	movq	%rax, %rdi
	call	splitmix
	xorq	%rbx, %rax
	movq	%rax, %rdi
	call	splitmix
	popq	%rbx
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE12:
	.size	hash5, .-hash5
	.type	new_row, @function
new_row:
.LFB29:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbp
	movl	%esi, %ebx
	movl	$7888, %esi
	movl	$1, %edi
	call	calloc@PLT
	testq	%rax, %rax
	je	.L9
	movl	263104(%rbp), %ecx
	movl	$0, %edx
.L6:
	movb	$-1, 7300(%rax,%rdx)
	movl	%ecx, 4672(%rax,%rdx,4)
	addq	$1, %rdx
	cmpq	$292, %rdx
	jne	.L6
	movslq	%ebx, %rbx
	movq	%rax, 0(%rbp,%rbx,8)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L9:
	.cfi_restore_state
	call	abort@PLT
	.cfi_endproc
.LFE29:
	.size	new_row, .-new_row
	.type	gauss_from, @function
gauss_from:
.LFB16:
	.cfi_startproc
	subq	$24, %rsp
	.cfi_def_cfa_offset 32
	movsd	%xmm1, 8(%rsp)
	call	log@PLT
	mulsd	.LC0(%rip), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm0, %xmm1
	ja	.L15
	sqrtsd	%xmm0, %xmm0
	movsd	%xmm0, (%rsp)
.L13:
	movsd	8(%rsp), %xmm0
	mulsd	.LC2(%rip), %xmm0
	call	cos@PLT
	mulsd	(%rsp), %xmm0
	addq	$24, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L15:
	.cfi_restore_state
	call	sqrt@PLT
	movsd	%xmm0, (%rsp)
	jmp	.L13
	.cfi_endproc
.LFE16:
	.size	gauss_from, .-gauss_from
	.type	next_u64, @function
next_u64:
.LFB15:
	.cfi_startproc
	movq	262672(%rdi), %rax
	movq	262664(%rdi), %rcx
	movq	%rcx, %rsi
	xorq	262680(%rdi), %rsi
	movq	%rax, %rdx
	xorq	262688(%rdi), %rdx
	movq	%rax, %r8
	xorq	%rsi, %r8
	movq	%r8, 262672(%rdi)
	xorq	%rdx, %rcx
	movq	%rcx, 262664(%rdi)
	movq	%rax, %rcx
	salq	$17, %rcx
	xorq	%rsi, %rcx
	movq	%rcx, 262680(%rdi)
	rorq	$19, %rdx
	movq	%rdx, 262688(%rdi)
	leaq	(%rax,%rax,4), %rax
	rolq	$7, %rax
	leaq	(%rax,%rax,8), %rax
	ret
	.cfi_endproc
.LFE15:
	.size	next_u64, .-next_u64
	.type	next_gauss, @function
next_gauss:
.LFB17:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$16, %rsp
	.cfi_def_cfa_offset 32
	movq	%rdi, %rbx
	call	next_u64
	shrq	$11, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	addsd	.LC3(%rip), %xmm0
	mulsd	.LC4(%rip), %xmm0
	movsd	%xmm0, 8(%rsp)
	movq	%rbx, %rdi
	call	next_u64
	shrq	$11, %rax
	pxor	%xmm0, %xmm0
	cvtsi2sdq	%rax, %xmm0
	addsd	.LC3(%rip), %xmm0
	mulsd	.LC4(%rip), %xmm0
	movsd	8(%rsp), %xmm1
	call	gauss_from
	addq	$16, %rsp
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE17:
	.size	next_gauss, .-next_gauss
	.type	draw_log_r, @function
draw_log_r:
.LFB45:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$24, %rsp
	.cfi_def_cfa_offset 48
	movq	%rdi, %rbp
	movslq	%esi, %rbx
	leaq	nominal_ohm(%rip), %rax
	movsd	(%rax,%rbx,8), %xmm0
	call	log10@PLT
	movsd	%xmm0, 8(%rsp)
	movq	262728(%rbp,%rbx,8), %rbx
	movq	%rbp, %rdi
	call	next_gauss
	movq	%rbx, %xmm1
	mulsd	%xmm0, %xmm1
	mo