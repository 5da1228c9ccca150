	.file	"lzf_macro_dpi.c"
	.text
	.type	unpack_levels, @function
unpack_levels:
.LFB0:
	.cfi_startproc
	movl	$0, %eax
.L2:
	leal	15(%rax), %edx
	testl	%eax, %eax
	cmovns	%eax, %edx
	sarl	$4, %edx
	movslq	%edx, %rdx
	leal	(%rax,%rax), %ecx
	andl	$30, %ecx
	movl	(%rdi,%rdx,4), %edx
	shrl	%cl, %edx
	andl	$3, %edx
	movb	%dl, (%rsi,%rax)
	addq	$1, %rax
	cmpq	$292, %rax
	jne	.L2
	ret
	.cfi_endproc
.LFE0:
	.size	unpack_levels, .-unpack_levels
	.type	unpack_mask, @function
unpack_mask:
.LFB2:
	.cfi_startproc
	movl	$0, %ecx
.L5:
	leal	31(%rcx), %eax
	testl	%ecx, %ecx
	cmovns	%ecx, %eax
	sarl	$5, %eax
	cltq
	movl	(%rdi,%rax,4), %eax
	shrl	%cl, %eax
	andl	$1, %eax
	movb	%al, (%rsi,%rcx)
	addq	$1, %rcx
	cmpq	$292, %rcx
	jne	.L5
	ret
	.cfi_endproc
.LFE2:
	.size	unpack_mask, .-unpack_mask
	.globl	lzf_macro_dpi_new
	.type	lzf_macro_dpi_new, @function
lzf_macro_dpi_new:
.LFB3:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_new@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE3:
	.size	lzf_macro_dpi_new, .-lzf_macro_dpi_new
	.globl	lzf_macro_dpi_cycle
	.type	lzf_macro_dpi_cycle, @function
lzf_macro_dpi_cycle:
.LFB4:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_cycle@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE4:
	.size	lzf_macro_dpi_cycle, .-lzf_macro_dpi_cycle
	.globl	lzf_macro_dpi_load_all
	.type	lzf_macro_dpi_load_all, @function
lzf_macro_dpi_load_all:
.LFB5:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$312, %rsp
	.cfi_def_cfa_offset 336
	movq	%rdi, %rbx
	movq	%rsi, %rdi
	movq	%rsp, %rbp
	movq	%rbp, %rsi
	call	unpack_levels
	movq	%rbp, %rsi
	movq	%rbx, %rdi
	call	lzf_macro_load_all@PLT
	addq	$312, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE5:
	.size	lzf_macro_dpi_load_all, .-lzf_macro_dpi_load_all
	.globl	lzf_macro_dpi_load_row
	.type	lzf_macro_dpi_load_row, @function
lzf_macro_dpi_load_row:
.LFB6:
	.cfi_startproc
	pushq	%r12
	.cfi_def_cfa_offset 16
	.cfi_offset 12, -16
	pushq	%rbp
	.cfi_def_cfa_offset 24
	.cfi_offset 6, -24
	pushq	%rbx
	.cfi_def_cfa_offset 32
	.cfi_offset 3, -32
	subq	$304, %rsp
	.cfi_def_cfa_offset 336
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movq	%rdx, %rdi
	movq	%rsp, %r12
	movq	%r12, %rsi
	call	unpack_levels
	movq	%r12, %rdx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	lzf_macro_load_row@PLT
	addq	$304, %rsp
	.cfi_def_cfa_offset 32
	popq	%rbx
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE6:
	.size	lzf_macro_dpi_load_row, .-lzf_macro_dpi_load_row
	.globl	lzf_macro_dpi_sense
	.type	lzf_macro_dpi_sense, @function
lzf_macro_dpi_sense:
.LFB7:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$304, %rsp
	.cfi_def_cfa_offset 320
	movq	%rcx, %rbx
	movl	%edx, %r8d
	sarl	$12, %r8d
	movl	%edx, %ecx
	sarl	$6, %ecx
	andl	$63, %ecx
	andl	$63, %edx
	movq	%rsp, %r9
	andl	$63, %r8d
	call	lzf_macro_sense@PLT
	pxor	%xmm0, %xmm0
	movups	%xmm0, (%rbx)
	movups	%xmm0, 16(%rbx)
	movups	%xmm0, 32(%rbx)
	movups	%xmm0, 48(%rbx)
	movups	%xmm0, 60(%rbx)
	movl	$0, %edx
.L16:
	leal	15(%rdx), %eax
	testl	%edx, %edx
	cmovns	%edx, %eax
	sarl	$4, %eax
	cltq
	movzbl	(%rsp,%rdx), %esi
	andl	$3, %esi
	leal	(%rdx,%rdx), %ecx
	andl	$30, %ecx
	sall	%cl, %esi
	orl	%esi, (%rbx,%rax,4)
	addq	$1, %rdx
	cmpq	$292, %rdx
	jne	.L16
	addq	$304, %rsp
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE7:
	.size	lzf_macro_dpi_sense, .-lzf_macro_dpi_sense
	.globl	lzf_macro_dpi_pulse
	.type	lzf_macro_dpi_pulse, @function
lzf_macro_dpi_pulse:
.LFB8:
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
	subq	$312, %rsp
	.cfi_def_cfa_offset 352
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	%edx, %r12d
	movq	%rcx, %rdi
	movq	%rsp, %r13
	movq	%r13, %rsi
	call	unpack_mask
	movq	%r13, %rcx
	movl	%r12d, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	lzf_macro_pulse@PLT
	addq	$312, %rsp
	.cfi_def_cfa_offset 40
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
.LFE8:
	.size	lzf_macro_dpi_pulse, .-lzf_macro_dpi_pulse
	.globl	lzf_macro_dpi_pulse_cut
	.type	lzf_macro_dpi_pulse_cut, @function
lzf_macro_dpi_pulse_cut:
.LFB9:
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
	subq	$312, %rsp
	.cfi_def_cfa_offset 352
	movq	%rdi, %rbx
	movl	%esi, %ebp
	movl	%edx, %r12d
	movq	%rcx, %rdi
	movq	%rsp, %r13
	movq	%r13, %rsi
	call	unpack_mask
	movq	%r13, %rcx
	movl	%r12d, %edx
	movl	%ebp, %esi
	movq	%rbx, %rdi
	call	lzf_macro_pulse_cut@PLT
	addq	$312, %rsp
	.cfi_def_cfa_offset 40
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
.LFE9:
	.size	lzf_macro_dpi_pulse_cut, .-lzf_macro_dpi_pulse_cut
	.globl	lzf_macro_dpi_resistance
	.type	lzf_macro_dpi_resistance, @function
lzf_macro_dpi_resistance:
.LFB10:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_resistance@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE10:
	.size	lzf_macro_dpi_resistance, .-lzf_macro_dpi_resistance
	.globl	lzf_macro_dpi_set_stuck
	.type	lzf_macro_dpi_set_stuck, @function
lzf_macro_dpi_set_stuck:
.LFB11:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_stuck@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE11:
	.size	lzf_macro_dpi_set_stuck, .-lzf_macro_dpi_set_stuck
	.globl	lzf_macro_dpi_set_raw_ber
	.type	lzf_macro_dpi_set_raw_ber, @function
lzf_macro_dpi_set_raw_ber:
.LFB12:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_raw_ber@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE12:
	.size	lzf_macro_dpi_set_raw_ber, .-lzf_macro_dpi_set_raw_ber
	.globl	lzf_macro_dpi_set_age
	.type	lzf_macro_dpi_set_age, @function
lzf_macro_dpi_set_age:
.LFB13:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_age@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE13:
	.size	lzf_macro_dpi_set_age, .-lzf_macro_dpi_set_age
	.globl	lzf_macro_dpi_advance
	.type	lzf_macro_dpi_advance, @function
lzf_macro_dpi_advance:
.LFB14:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_advance@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE14:
	.size	lzf_macro_dpi_advance, .-lzf_macro_dpi_advance
	.globl	lzf_macro_dpi_set_time_scale
	.type	lzf_macro_dpi_set_time_scale, @function
lzf_macro_dpi_set_time_scale:
.LFB15:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_time_scale@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE15:
	.size	lzf_macro_dpi_set_time_scale, .-lzf_macro_dpi_set_time_scale
	.globl	lzf_macro_dpi_set_spread
	.type	lzf_macro_dpi_set_spread, @function
lzf_macro_dpi_set_spread:
.LFB16:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_spread@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE16:
	.size	lzf_macro_dpi_set_spread, .-lzf_macro_dpi_set_spread
	.globl	lzf_macro_dpi_set_drift
	.type	lzf_macro_dpi_set_drift, @function
lzf_macro_dpi_set_drift:
.LFB17:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_drift@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE17:
	.size	lzf_macro_dpi_set_drift, .-lzf_macro_dpi_set_drift
	.globl	lzf_macro_dpi_set_overshoot
	.type	lzf_macro_dpi_set_overshoot, @function
lzf_macro_dpi_set_overshoot:
.LFB18:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	lzf_macro_set_overshoot@PLT
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE18:
