	.file	"gd_model.c"
	.text
	.type	sat16, @function
sat16:
.LFB12:
	.cfi_startproc
	movl	$32767, %eax
	cmpq	$32767, %rdi
	jg	.L1
	cmpq	$-32768, %rdi
	movl	$-32768, %eax
	cmovge	%edi, %eax
.L1:
	ret
	.cfi_endproc
.LFE12:
	.size	sat16, .-sat16
	.type	merge_strobes, @function
merge_strobes:
.LFB18:
	.cfi_startproc
	movl	%edi, %eax
	movl	$0, %r8d
	movl	$255, %r9d
	jmp	.L7
.L6:
	addl	$1, %r8d
	cmpl	$4, %r8d
	je	.L9
.L7:
	btl	%r8d, %edx
	jnc	.L6
	leal	0(,%r8,8), %ecx
	movl	%r9d, %edi
	sall	%cl, %edi
	movl	%edi, %ecx
	movl	%eax, %edi
	xorl	%esi, %edi
	andl	%edi, %ecx
	xorl	%ecx, %eax
	jmp	.L6
.L9:
	ret
	.cfi_endproc
.LFE18:
	.size	merge_strobes, .-merge_strobes
	.type	settings_at, @function
settings_at:
.LFB22:
	.cfi_startproc
	movl	26928+model(%rip), %eax
	leal	-1(%rax), %edx
	leaq	828+model(%rip), %rcx
	testl	%edx, %edx
	jle	.L10
	cltq
	imulq	$816, %rax, %rax
	leaq	-828(%rcx), %rcx
	addq	%rcx, %rax
.L13:
	cmpq	%rdi, (%rax)
	jle	.L16
	subq	$816, %rax
	subl	$1, %edx
	jne	.L13
	leaq	828+model(%rip), %rcx
	jmp	.L10
.L16:
	movslq	%edx, %rax
	addq	$1, %rax
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	leaq	12(%rdx,%rax), %rcx
.L10:
	movq	%rcx, %rax
	ret
	.cfi_endproc
.LFE22:
	.size	settings_at, .-settings_at
	.type	stage_input, @function
stage_input:
.LFB36:
	.cfi_startproc
	testl	%esi, %esi
	je	.L20
	movslq	%edi, %rdi
	andl	$511, %edx
	imulq	$10792, %rdi, %rdi
	leaq	512(%rdx,%rdi), %rdx
	leaq	chains(%rip), %rax
	movq	(%rax,%rdx,8), %rax
	ret
.L20:
	movslq	%edi, %rdi
	andl	$511, %edx
	imulq	$10792, %rdi, %rdi
	addq	%rdx, %rdi
	leaq	chains(%rip), %rax
	movq	(%rax,%rdi,8), %rax
	ret
	.cfi_endproc
.LFE36:
	.size	stage_input, .-stage_input
	.type	neighbor_sample, @function
neighbor_sample:
.LFB42:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	movl	%edi, %ebx
	movq	%rsi, %rbp
	movq	%rsi, %rdi
	call	settings_at
	movslq	%ebx, %rdx
	testb	$1, 280(%rax,%rdx,4)
	je	.L26
	movslq	%ebx, %rax
	leaq	-8(%rbp), %rcx
	andl	$511, %ecx
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	addq	%rdx, %rax
	cmpb	$0, 59768(%rcx,%rax)
	jne	.L27
	movslq	%ebx, %rbx
	andl	$511, %ebp
	imulq	$10792, %rbx, %rbx
	leaq	1536(%rbp,%rbx), %rdx
	leaq	chains(%rip), %rax
	movq	(%rax,%rdx,8), %rax
.L23:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L26:
	.cfi_restore_state
	movl	$0, %eax
	jmp	.L23
.L27:
	movl	$0, %eax
	jmp	.L23
	.cfi_endproc
.LFE42:
	.size	neighbor_sample, .-neighbor_sample
	.type	global_rw, @function
global_rw:
.LFB51:
	.cfi_startproc
	subl	$32, %edi
	cmpl	$84, %edi
	ja	.L44
	movl	%edi, %edi
	leaq	.L31(%rip), %rdx
	movslq	(%rdx,%rdi,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L31:
	.long	.L43-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L42-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L41-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L40-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L39-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L38-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L37-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L36-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L35-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L34-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L33-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L32-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L44-.L31
	.long	.L30-.L31
	.text
.L43:
	movl	$990977, (%rsi)
	leaq	35716+model(%rip), %rax
	ret
.L42:
	movl	$65535, (%rsi)
	leaq	35720+model(%rip), %rax
	ret
.L41:
	movl	$255, (%rsi)
	leaq	35724+model(%rip), %rax
	ret
.L40:
	movl	$119480067, (%rsi)
	leaq	35728+model(%rip), %rax
	ret
.L39:
	movl	$-1, (%rsi)
	leaq	35732+model(%rip), %rax
	ret
.L38:
	movl	$-1, (%rsi)
	leaq	35736+model(%rip), %rax
	ret
.L37:
	movl	$255, (%rsi)
	leaq	35740+model(%rip), %rax
	ret
.L36:
	movl	$-1, (%rsi)
	leaq	35744+model(%rip), %rax
	ret
.L35:
	movl	$65535, (%rsi)
	leaq	35748+model(%rip), %rax
	ret
.L34:
	movl	$65535, (%rsi)
	leaq	35752+model(%rip), %rax
	ret
.L33:
	movl	$-16, (%rsi)
	leaq	35756+model(%rip), %rax
	ret
.L32:
	movl	$16777200, (%rsi)
	leaq	35760+model(%rip), %rax
	ret
.L30:
	movl	$511, (%rsi)
	leaq	35764+model(%rip), %rax
	ret
.L44:
	movl	$0, %eax
	ret
	.cfi_endproc
.LFE51:
	.size	global_rw, .-global_rw
	.type	shadow_global, @function
shadow_global:
.LFB52:
	.cfi_startproc
	cmpl	$28, %edi
	je	.L46
	ja	.L47
	cmpl	$20, %edi
	je	.L48
	cmpl	$24, %edi
	jne	.L54
	movl	$15, (%rsi)
	leaq	24+model(%rip), %rax
	ret
.L54:
	cmpl	$16, %edi
	jne	.L55
	movl	$65535, (%rsi)
	leaq	16+model(%rip), %rax
	ret
.L55:
	movl	$0, %eax
	ret
.L47:
	cmpl	$80, %edi
	je	.L52
	cmpl	$84, %edi
	jne	.L56
	movl	$4095, (%rsi)
	leaq	812+model(%rip), %rax
	ret
.L56:
	movl	$0, %eax
	ret
.L48:
	movl	$65535, (%rsi)
	leaq	20+model(%rip), %rax
	ret
.L46:
	movl	$65535, (%rsi)
	leaq	28+model(%rip), %rax
	ret
.L52:
	movl	$987135, (%rsi)
	leaq	808+model(%rip), %rax
	ret
	.cfi_endproc
.LFE52:
	.size	shadow_global, .-shadow_global
	.type	build_tables, @function
build_tables:
.LFB19:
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
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movl	tables_ready(%rip), %eax
	movl	%eax, 20(%rsp)
	testl	%eax, %eax
	jne	.L81
	movl	$0, %ebx
	jmp	.L63
.L80:
	call	sqrt@PLT
	jmp	.L61
.L62:
	cvttsd2siq	%xmm2, %rdx
	leaq	rsqrt_table(%rip), %rax
	movl	%edx, (%rax,%rbx,4)
	addq	$1, %rbx
	cmpq	$128, %rbx
	je	.L83
.L63:
	pxor	%xmm0, %xmm0
	cvtsi2sdl	%ebx, %xmm0
	addsd	%xmm0, %xmm0
	addsd	.LC1(%rip), %xmm0
	pxor	%xmm1, %xmm1
	ucomisd	%xmm0, %xmm1
	ja	.L80
	sqrtsd	%xmm0, %xmm0
.L61:
	movsd	.LC3(%rip), %xmm1
	divsd	%xmm0, %xmm1
	movsd	.LC4(%rip), %xmm0
	addsd	%xmm1, %xmm0
	movapd	%xmm0, %xmm2
	movsd	.LC9(%rip), %xmm1
	andpd	%xmm0, %xmm1
	movsd	.LC5(%rip), %xmm3
	ucomisd	%xmm1, %xmm3
	jbe	.L62
	cvttsd2siq	%xmm0, %rax
	pxor	%xmm1, %xmm1
	cvtsi2sdq	%rax, %xmm1
	movapd	%xmm1, %xmm2
	cmpnlesd	%xmm0, %xmm2
	movsd	.LC1(%rip), %xmm3
	andpd	%xmm3, %xmm2
	subsd	%xmm2, %xmm1
	movsd	.LC9(%rip), %xmm2
	andnpd	%xmm0, %xmm2
	orpd	%xmm1, %xmm2
	jmp	.L62
.L83:
	leaq	512+power_delta(%rip), %r15
	leaq	260+power_table(%rip), %r14
	movl	$0, %r12d
	movl	$1, %r13d
	jmp	.L64
.L86:
	cmpl	$1, 12(%rsp)
	jle	.L73
	movl	20(%rsp), %eax
	movl	$1, %edx
.L67:
	imulq	%rbx, %rdx
	addl	$1, %eax
	cmpl	%ebp, %eax
	jl	.L67
.L66:
	movq	%rdx, (%rsp)
	fildq	(%rsp)
	leaq	-16(%rsp), %rsp
	.cfi_def_cfa_offset 112
	fstpt	(%rsp)
	movl	32(%rsp), %edi
	call	ldexpl@PLT
	addq	$16, %rsp
	.cfi_def_cfa_offset 96
.L68:
	cmpl	$1, %r13d
	je	.L84
.L69:
	fadds	.LC7(%rip)
	fnstcw	30(%rsp)
	movzwl	30(%rsp), %eax
	andb	$-13, %ah
	orb	$4, %ah
	movw	%ax, 28(%rsp)
	fldcw	28(%rsp)
	frndint
	fldcw	30(%rsp)
	movzwl	30(%rsp), %eax
	orb	$12, %ah
	movw	%ax, 26(%rsp)
	fldcw	26(%rsp)
	fistpq	(%rsp)
	fldcw	30(%rsp)
	movq	(%rsp), %rax
	movl	%eax, (%r14,%rbx,4)
	addq	$1, %rbx
	cmpq	$65, %rbx
	je	.L85
.L70:
	testb	$1, %r12b
	je	.L86
	fildl	12(%rsp)
	fmuls	.LC7(%rip)
	leaq	-32(%rsp), %rsp
	.cfi_def_cfa_offset 128
	fstpt	16(%rsp)
	movl	%ebx, 32(%rsp)
	fildl	32(%rsp)
	fmuls	.LC8(%rip)
	fstpt	(%rsp)
	call	powl@PLT
	fmuls	.LC0(%rip)
	addq	$32, %rsp
	.cfi_def_cfa_offset 96
	jmp	.L68
.L73:
	movl	$1, %edx
	jmp	.L66
.L84:
	fstp	%st(0)
	flds	.LC0(%rip)
	jmp	.L69
.L85:
	leaq	-256(%r15), %rdx
	leaq	4(%r14), %rax
.L71:
	movl	(%rax), %ecx
	subl	-4(%rax), %ecx
	movl	%ecx, (%rdx)
	addq	$4, %rdx
	addq	$4, %rax
	cmpq	%r15, %rdx
	jne	.L71
	addl	$1, %r13d
	addl	$1, %r12d
	addq	$256, %r15
	addq	$260, %r14
	cmpl	$8, %r13d
	je	.L72
.L64:
	movl	%r12d, 12(%rsp)
	movl	%r12d, %ebp
	shrl	$31, %ebp
	addl	%r12d, %ebp
	sarl	%ebp
	leal	0(,%rbp,4), %edx
	movl	%ebp, %eax
	subl	%edx, %eax
	leal	17(%rax,%rax), %eax
	movl	%eax, 16(%rsp)
	movl	$0, %ebx
	jmp	.L70
.L72:
	movl	$1, tables_ready(%rip)
.L81:
	addq	$40, %rsp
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
.LFE19:
	.size	build_tables, .-build_tables
	.type	model_reset, @function
model_reset:
.LFB47:
	.cfi_startproc
	pushq	%r14
	.cfi_def_cfa_offset 16
	.cfi_offset 14, -16
	pushq	%r13
	.cfi_def_cfa_offset 24
	.cfi_offset 13, -24
	pushq	%r12
	.cfi_def_cfa_offset 32
	.cfi_offset 12, -32
	pushq	%rbp
	.cfi_def_cfa_offset 40
	.cfi_offset 6, -40
	pushq	%rbx
	.cfi_def_cfa_offset 48
	.cfi_offset 3, -48
	movq	8+model(%rip), %rbx
	movl	model(%rip), %r14d
	movl	4+model(%rip), %r13d
	movl	35768+model(%rip), %r12d
	movl	35712+model(%rip), %ebp
	movl	$38912, %edx
	movl	$0, %esi
	leaq	model(%rip), %rdi
	call	memset@PLT
	movl	$5525504, %edx
	movl	$0, %esi
	leaq	chains(%rip), %rdi
	call	memset@PLT
	movq	%rbx, 8+model(%rip)
	movl	%r14d, model(%rip)
	movl	%r13d, 4+model(%rip)
	movl	%r12d, 35768+model(%rip)
	movl	%ebp, 35712+model(%rip)
	movq	%rbx, 35696+model(%rip)
	movq	%rbx, 35704+model(%rip)
	leaq	16+model(%rip), %rdx
	movl	$100, %ecx
	movl	$0, %eax
	movq	%rdx, %rdi
	rep stosq
	movl	$32767, 16+model(%rip)
	movl	$32767, 20+model(%rip)
	movl	$5, 24+model(%rip)
	movl	$32767, 28+model(%rip)
	movl	$462528, 808+model(%rip)
	movl	$16, 812+model(%rip)
	leaq	280(%rdx), %rax
	leaq	536(%rdx), %rdx
.L88:
	movl	$1, (%rax)
	movl	$2031872, 256(%rax)
	addq	$4, %rax
	cmpq	%rdx, %rax
	jne	.L88
	movabsq	$-9223372036854775808, %rax
	movq	%rax, 816+model(%rip)
	movq	16+model(%rip), %rax
	movq	%rax, 828+model(%rip)
	movq	808+model(%rip), %rax
	movq	%rax, 1620+model(%rip)
	leaq	836+model(%rip), %rdi
	andq	$-8, %rdi
	leaq	828+model(%rip), %rax
	subq	%rdi, %rax
	leaq	16+model(%rip), %rsi
	subq	%rax, %rsi
	addl	$800, %eax
	shrl	$3, %eax
	movl	%eax, %ecx
	rep movsq
	movl	$1, 26928+model(%rip)
	movq	%rbx, 35672+model(%rip)
	movq	%rbx, 35680+model(%rip)
	movl	$266240, 35716+model(%rip)
	movl	$1024, 35720+model(%rip)
	movl	$35131393, 35728+model(%rip)
	movl	$1048576, 35732+model(%rip)
	movl	$134217728, 35736+model(%rip)
	movl	$96, 35740+model(%rip)
	movl	$-1, 35744+model(%rip)
	movl	$65535, 35748+model(%rip)
	movl	$65535, 35752+model(%rip)
	leaq	32780+chains(%rip), %rbx
	leaq	5525504(%rbx), %rbp
.L89:
	movl	$25964, %edx
	movl	$0, %esi
	movq	%rbx, %rdi
	call	memset@PLT
	movl	$1, 4(%rbx)
	movl	$2, 8(%rbx)
	movl	$-100000, 25932(%rbx)
	movl	$-100000, 25928(%rbx)
	movl	$-100000, 25924(%rbx)
	movl	$-100000, 25948(%rbx)
	addq	$86336, %rbx
	cmpq	%rbp, %rbx
	jne	.L89
	call	temp_reset@PLT
	popq	%rbx
	.cfi_def_cfa_offset 40
	popq	%rbp
	.cfi_def_cfa_offset 32
	popq	%r12
	.cfi_def_cfa_offset 24
	popq	%r13
	.cfi_def_cfa_offset 16
	popq	%r14
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE47:
	.size	model_reset, .-model_reset
	.type	request_build, @function
request_build:
.LFB31:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movq	%rsi, %rbp
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32808(%rdx,%rax), %eax
	cmpl	$1, %eax
	je	.L99
	cmpl	$2, %eax
	je	.L100
.L96:
	movl	%ebx, %edi
	call	temp_job_arrived@PLT
	jmp	.L97
.L99:
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	movl	58732(%rdx,%rax), %eax
.L95:
	testl	%eax, %eax
	je	.L96
	movl	%ebx, %edi
	call	temp_step_replaced@PLT
.L97:
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	leaq	58384(%rax,%rbx), %rdx
	movl	$40, %ecx
	movq	%rdx, %rdi
	movq	%rbp, %rsi
	rep movsq
	addq	%rbx, %rax
	movl	$1, 32808(%rax)
	movl	$0, 32796(%rax)
	movl	$0, 32832(%rax)
	movl	$-100000, 58728(%rax)
	movl	$0, 58732(%rax)
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L100:
	.cfi_restore_state
	leaq	chains(%rip), %rdx
	movslq	%edi, %rax
	imulq	$86336, %rax, %rcx
	movslq	32784(%rdx,%rcx), %rcx
	imulq	$21584, %rax, %rax
	leaq	14676(%rcx,%rax), %rax
	movl	12(%rdx,%rax,4), %eax
	jmp	.L95
	.cfi_endproc
.LFE31:
	.size	request_build, .-request_build
	.type	request_init, @function
request_init:
.LFB32:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	subq	$320, %rsp
	.cfi_def_cfa_offset 336
	movl	%edi, %ebx
	movq	%rsp, %rsi
	movl	$40, %ecx
	movl	$0, %eax
	movq	%rsi, %rdi
	rep stosq
	movl	$16777216, (%rsp)
	movl	%ebx, %edi
	call	request_build
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	addq	%rbx, %rax
	movl	$1, 32832(%rax)
	movl	$1, 32840(%rax)
	addq	$320, %rsp
	.cfi_def_cfa_offset 16
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE32:
	.size	request_init, .-request_init
	.type	bank_boundary, @function
bank_boundary:
.LFB35:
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
	movl	%edi, %ebx
	movl	%esi, %ebp
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$0, 60360(%rdx,%rax)
	je	.L104
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	cmpl	$0, 60364(%rdx,%rax)
	jne	.L104
	movq	%rax, %r12
	leaq	60368(%rdx), %rdi
	addq	%rax, %rdi
	leaq	32768(%rdx), %rax
	leaq	12(%rax,%r12), %rsi
	movl	$25964, %edx
	call	memcpy@PLT
	leaq	chains(%rip), %rax
	movl	$1, 60364(%rax,%r12)
.L104:
	testl	%ebp, %ebp
	jne	.L118
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	leaq	32780(%rdx,%rax), %rbp
	cmpl	$0, 32812(%rdx,%rax)
	je	.L109
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	cmpl	$0, 32792(%rdx,%rax)
	je	.L110
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rcx
	movl	32780(%rdx,%rcx), %ecx
	movslq	%ecx, %rsi
	imulq	$21584, %rax, %rax
	leaq	14676(%rsi,%rax), %rax
	cmpl	$0, 12(%rdx,%rax,4)
	jne	.L119
.L110:
	movl	0(%rbp), %ecx
	movl	4(%rbp), %esi
	movl	8(%rbp), %edi
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	%edi, 32780(%rax)
	movl	%esi, 32784(%rax)
	movl	%ecx, 32788(%rax)
	movl	$1, 32792(%rax)
	movl	$0, 32796(%rax)
	movl	$0, 32800(%rax)
	movl	$1, 32804(%rax)
	movl	$0, 32812(%rax)
	movl	$0, 32828(%rax)
	movl	$0, 32808(%rax)
	movl	32844(%rax), %ecx
	leal	1(%rcx), %edx
	andl	$255, %edx
	movl	%edx, 32844(%rax)
	movl	58740(%rax), %eax
	cmpl	$65534, %eax
	ja	.L111
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	addl	$1, %eax
	leaq	chains(%rip), %rcx
	movl	%eax, 58740(%rcx,%rdx)
.L111:
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	movl	$0, 60312(%rax,%rbx)
.L103:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbp
	.cfi_def_cfa_offset 16
	popq	%r12
	.cfi_def_cfa_offset 8
	ret
.L118:
	.cfi_restore_state
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32808(%rdx,%rax), %eax
	cmpl	$1, %eax
	je	.L120
	movl	$0, %esi
	cmpl	$2, %eax
	je	.L121
.L107:
	movl	%ebx, %edi
	call	temp_invalidated@PLT
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	addq	%rbx, %rax
	movl	$0, 32800(%rax)
	movl	$0, 32796(%rax)
	movl	$0, 32792(%rax)
	movl	$0, 32808(%rax)
	movl	$0, 32812(%rax)
	movl	$0, 32824(%rax)
	movl	$0, 32828(%rax)
	movl	32844(%rax), %ecx
	leal	1(%rcx), %edx
	andl	$255, %edx
	movl	%edx, 32844(%rax)
	movl	$0, 60312(%rax)
	jmp	.L103
.L120:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	movl	58732(%rdx,%rax), %esi
	jmp	.L107
.L121:
	leaq	chains(%rip), %rdx
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rcx
	movslq	32784(%rdx,%rcx), %rcx
	imulq	$21584, %rax, %rax
	leaq	14676(%rcx,%rax), %rax
	movl	12(%rdx,%rax,4), %esi
	jmp	.L107
.L119:
	movslq	%ebx, %rax
	imulq	$21584, %rax, %rax
	leaq	14672(%rsi,%rax), %rdx
	leaq	chains(%rip), %rax
	movl	16(%rax,%rdx,4), %esi
	movl	%ebx, %edi
	call	temp_step_rolled_back@PLT
	jmp	.L110
.L109:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$2, 32808(%rdx,%rax)
	jne	.L103
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rcx
	movslq	32784(%rdx,%rcx), %rcx
	imulq	$21584, %rax, %rax
	leaq	14676(%rcx,%rax), %rax
	cmpl	$0, 12(%rdx,%rax,4)
	jne	.L122
.L112:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$0, 32792(%rdx,%rax)
	je	.L113
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	cmpl	$0, 32804(%rdx,%rax)
	jne	.L123
.L113:
	movl	0(%rbp), %esi
	movl	4(%rbp), %edi
	movl	8(%rbp), %ecx
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	%edi, 32780(%rax)
	movl	%esi, 32784(%rax)
	movl	%ecx, 32788(%rax)
.L114:
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	$1, 32792(%rax)
	movl	$0, 32796(%rax)
	movl	$0, 32804(%rax)
	cmpl	$0, 32836(%rax)
	je	.L115
	movq	%rdx, %rax
	leaq	chains(%rip), %rdx
	movl	$0, 32824(%rdx,%rax)
.L115:
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	32824(%rax), %edx
	movl	%edx, 32828(%rax)
	movl	$0, 32840(%rax)
	movl	$0, 32808(%rax)
	movl	32844(%rax), %ecx
	leal	1(%rcx), %edx
	andl	$255, %edx
	movl	%edx, 32844(%rax)
	movl	58736(%rax), %eax
	cmpl	$65534, %eax
	ja	.L103
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	addl	$1, %eax
	leaq	chains(%rip), %rdx
	movl	%eax, 58736(%rdx,%rbx)
	jmp	.L103
.L122:
	movl	%ebx, %edi
	call	temp_step_swapped@PLT
	jmp	.L112
.L123:
	movl	0(%rbp), %ecx
	movl	4(%rbp), %edi
	movl	8(%rbp), %esi
	movq	%rax, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	%edi, 32780(%rax)
	movl	%esi, 32784(%rax)
	movl	%ecx, 32788(%rax)
	movl	$1, 32800(%rax)
	jmp	.L114
	.cfi_endproc
.LFE35:
	.size	bank_boundary, .-bank_boundary
	.type	request_rollback, @function
request_rollback:
.LFB33:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	%esi, 32844(%rdx,%rax)
	je	.L125
	movl	$1, 32820(%rdx,%rax)
	movl	$0, %eax
.L124:
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 8
	ret
.L125:
	.cfi_restore_state
	movl	%edi, %ebx
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$0, 32800(%rdx,%rax)
	je	.L127
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	cmpl	$0, 32812(%rdx,%rax)
	jne	.L127
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32808(%rdx,%rax), %eax
	cmpl	$1, %eax
	je	.L134
	cmpl	$2, %eax
	je	.L135
.L131:
	movl	%ebx, %edi
	call	temp_job_arrived@PLT
	jmp	.L132
.L127:
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	movl	$1, 32816(%rax,%rbx)
	movl	$0, %eax
	jmp	.L124
.L134:
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	movl	58732(%rdx,%rax), %eax
.L130:
	testl	%eax, %eax
	je	.L131
	movl	%ebx, %edi
	call	temp_step_aborted@PLT
.L132:
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	addq	%rbx, %rax
	movl	$1, 32812(%rax)
	movl	$0, 32808(%rax)
	movl	$0, 32796(%rax)
	movl	$0, 32840(%rax)
	movl	$1, %eax
	jmp	.L124
.L135:
	leaq	chains(%rip), %rdx
	movslq	%edi, %rax
	imulq	$86336, %rax, %rcx
	movslq	32784(%rdx,%rcx), %rcx
	imulq	$21584, %rax, %rax
	leaq	14676(%rcx,%rax), %rax
	movl	12(%rdx,%rax,4), %eax
	jmp	.L130
	.cfi_endproc
.LFE33:
	.size	request_rollback, .-request_rollback
	.type	env_write_refused, @function
env_write_refused:
.LFB50:
	.cfi_startproc
	movl	%edi, %ecx
	movslq	%edi, %r8
	movl	$1, %eax
	leaq	model(%rip), %rdi
	testb	$4, 296(%rdi,%r8,4)
	jne	.L136
	testb	$4, 280(%rdx,%r8,4)
	jne	.L136
	movl	%esi, %edx
	shrl	$8, %edx
	andl	$31, %edx
	xorl	$16, %edx
	leal	-16(%rdx), %eax
	subl	$8, %edx
	cmpl	$16, %edx
	ja	.L140
	testl	%eax, %eax
	je	.L140
	shrl	$16, %esi
	andl	$31, %esi
	xorl	$16, %esi
	leal	-16(%rsi), %edi
	subl	$8, %esi
	cmpl	$16, %esi
	ja	.L141
	testl	%edi, %edi
	je	.L141
	movl	model(%rip), %esi
	addl	%ecx, %eax
	cltd
	idivl	%esi
	leal	(%rdx,%rsi), %eax
	cltd
	idivl	%esi
	movl	%edx, %r8d
	leal	(%rcx,%rdi), %eax
	cltd
	idivl	%esi
	leal	(%rdx,%rsi), %eax
	cltd
	idivl	%esi
	cmpl	%edx, %r8d
	sete	%al
	cmpl	%r8d, %ecx
	sete	%sil
	orl	%esi, %eax
	cmpl	%edx, %ecx
	sete	%dl
	orl	%edx, %eax
	movzbl	%al, %eax
	ret
.L140:
	movl	$1, %eax
	ret
.L141:
	movl	$1, %eax
.L136:
	ret
	.cfi_endproc
.LFE50:
	.size	env_write_refused, .-env_write_refused
	.type	stage_peak, @function
stage_peak:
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
	subq	$32, %rsp
	.cfi_def_cfa_offset 88
	movl	%edi, %r15d
	movl	%esi, %ebp
	movq	%rdx, %rbx
	movq	%rdx, %rdi
	call	settings_at
	movq	%rax, %r12
	movslq	%ebp, %rax
	movl	(%r12,%rax,4), %r14d
	movslq	%r15d, %rax
	testb	$2, 280(%r12,%rax,4)
	je	.L142
	movzwl	%r14w, %r14d
	movq	%rbx, %rdx
	movl	%ebp, %esi
	movl	%r15d, %edi
	call	stage_input
	movq	%rax, (%rsp)
	movq	%rax, %rsi
	sarq	$32, %rsi
	movq	%rsi, 8(%rsp)
	movl	%esi, %r13d
	imull	%esi, %r13d
	movl	%eax, %edi
	imull	%eax, %edi
	addl	%edi, %r13d
	movl	%r13d, %eax
	movq	%r14, %rdx
	imulq	%r14, %rdx
	cmpq	%rax, %rdx
	jnb	.L142
	leal	(%rbp,%rbp), %ecx
	movl	8(%r12), %eax
	shrl	%cl, %eax
	andl	$3, %eax
	je	.L144
	cmpl	$1, %eax
	setne	%al
	movzbl	%al, %eax
	leal	3(%rax,%rax), %eax
	movl	%eax, 16(%rsp)
	leaq	-1(%rbx), %rdx
	movl	%ebp, %esi
	movl	%r15d, %edi
	call	stage_input
	movq	%rax, %rdx
	sarq	$32, %rdx
	imull	%eax, %eax
	imull	%edx, %edx
	addl	%edx, %eax
	cmpl	%r13d, %eax
	jnb	.L142
	leaq	1(%rbx), %rdx
	movl	%ebp, %esi
	movl	%r15d, %edi
	call	stage_input
	movq	%rax, %rdx
	sarq	$32, %rdx
	imull	%edx, %edx
	imull	%eax, %eax
	addl	%eax, %edx
	cmpl	%edx, %r13d
	jb	.L142
	cmpl	$5, 16(%rsp)
	je	.L173
.L144:
	movl	26928+model(%rip), %edx
	testl	%edx, %edx
	jle	.L147
	leaq	816+model(%rip), %rax
	movslq	%edx, %rcx
	imulq	$816, %rcx, %rcx
	addq	%rax, %rcx
	jmp	.L149
.L173:
	leaq	-2(%rbx), %rdx
	movl	%ebp, %esi
	movl	%r15d, %edi
	call	stage_input
	movq	%rax, %rdx
	sarq	$32, %rdx
	imull	%edx, %edx
	imull	%eax, %eax
	addl	%edx, %eax
	cmpl	%r13d, %eax
	jnb	.L142
	leaq	2(%rbx), %rdx
	movl	%ebp, %esi
	movl	%r15d, %edi
	call	stage_input
	movq	%rax, %rdx
	sarq	$32, %rdx
	imull	%edx, %edx
	imull	%eax, %eax
	addl	%edx, %eax
	cmpl	%eax, %r13d
	jnb	.L144
	jmp	.L142
.L148:
	addq	$816, %rax
	cmpq	%rcx, %rax
	je	.L147
.L149:
	cmpl	$0, 8(%rax)
	je	.L148
	movq	%rbx, %rdx
	subq	(%rax), %rdx
	addq	$31, %rdx
	cmpq	$62, %rdx
	ja	.L148
	jmp	.L142
.L150:
	addq	$160, %rax
	cmpq	%rcx, %rax
	je	.L174
.L151:
	cmpl	$0, (%rax)
	je	.L150
	cmpq	%rdi, 8(%rax)
	jl	.L150
	addl	$1, %esi
	jmp	.L150
.L174:
	cmpl	$7, %esi
	jle	.L152
	movslq	%r15d, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32776(%rdx,%rax), %eax
	cmpl	$-1, %eax
	je	.L142
	movslq	%r15d, %rdx
	imulq	$86336, %rdx, %rdx
	addl	$1, %eax
	leaq	chains(%rip), %rcx
	movl	%eax, 32776(%rcx,%rdx)
	jmp	.L142
.L152:
	movl	$32, %ecx
	testl	%r13d, %r13d
	je	.L153
	js	.L165
	movl	%r13d, %eax
	movl	$0, %ecx
.L154:
	addl	$1, %ecx
	addl	%eax, %eax
	jns	.L154
.L153:
	movl	%ecx, %eax
	shrl	$31, %eax
	addl	%eax, %ecx
	movl	%ecx, %esi
	sarl	%esi
	andl	$-2, %ecx
	sall	%cl, %r13d
	shrl	$25, %r13d
	movl	%r13d, %eax
	leaq	rsqrt_table(%rip), %rcx
	movl	(%rcx,%rax,4), %eax
	imulq	%r14, %rax
	movl	$17, %ecx
	subl	%esi, %ecx
	shrq	%cl, %rax
	movl	$32768, %ecx
	cmpq	%rcx, %rax
	cmovg	%rcx, %rax
	subq	%rax, %rcx
	movq	%rcx, %r14
	movq	16(%rsp), %rax
	leaq	(%rax,%rdx), %rsi
	leaq	chains(%rip), %rax
	addq	%rax, %rsi
	movl	$0, %edi
	movl	$0, %eax
	leaq	chains(%rip), %r10
	movslq	%ebp, %rcx
	movslq	%r15d, %r9
	imulq	$86336, %r9, %r9
	leaq	(%rcx,%rcx,4), %r8
	salq	$10, %r8
.L157:
	cmpl	$0, 22528(%rsi)
	je	.L155
	movslq	%edi, %rcx
	leaq	(%rcx,%rcx,4), %rcx
	salq	$5, %rcx
	addq	%r9, %rcx
	addq	%r8, %rcx
	movq	22536(%r10,%rcx), %rcx
	cmpq	%rcx, 22536(%rsi)
	cmovl	%eax, %edi
	addl	$1, %eax
	addq	$160, %rsi
	cmpl	$32, %eax
	jne	.L157
	movl	%edi, %eax
.L155:
	leaq	chains(%rip), %r13
	movslq	%eax, %r10
	movslq	%ebp, %r9
	movslq	%r15d, %r8
	leaq	0(,%r10,4), %rcx
	leaq	(%rcx,%r10), %rsi
	salq	$5, %rsi
	imulq	$86336, %r8, %r8
	leaq	(%rsi,%r8), %rdi
	leaq	0(,%r9,4), %rsi
	movq	%rsi, 24(%rsp)
	addq	%r9, %rsi
	salq	$10, %rsi
	addq	%rdi, %rsi
	movl	$1, 22528(%r13,%rsi)
	movq	%rbx, 22536(%r13,%rsi)
	movslq	(%rsp), %rsi
	imulq	%r14, %rsi
	sarq	$15, %rsi
	movslq	%r15d, %rdi
	leaq	(%r10,%r10,4), %rcx
	salq	$5, %rcx
	imulq	$86336, %rdi, %rdi
	addq	%rdi, %rcx
	leaq	(%r9,%r9,4), %rdi
	salq	$10, %rdi
	addq	%rdi, %rcx
	movl	%esi, 22544(%r13,%rcx)
	movq	8(%rsp), %rbx
	imulq	%r14, %rbx
	movq	%rbx, %r14
	sarq	$15, %r14
	movslq	%r15d, %rax
	leaq	0(,%r10,4), %rsi
	leaq	(%rsi,%r10), %rcx
	salq	$5, %rcx
	imulq	$86336, %rax, %rax
	addq	%rax, %rcx
	leaq	(%r9,%r9,4), %rax
	salq	$10, %rax
	addq	%rax, %rcx
	movl	%r14d, 22548(%r13,%rcx)
	movq	16(%rsp), %rax
	leaq	22552(%rdx,%rax), %rax
	addq	%r10, %rsi
	salq	$5, %rsi
	addq	%rsi, %rax
	addq	%r13, %rax
	movq	%r11, %rdx
	salq	$5, %rdx
	addq	%r11, %rdx
	leaq	16(%r12,%rdx,4), %rdx
	movdqu	(%rdx), %xmm0
	movups	%xmm0, (%rax)
	movdqu	16(%rdx), %xmm1
	movups	%xmm1, 16(%rax)
	movdqu	32(%rdx), %xmm2
	movups	%xmm2, 32(%rax)
	movdqu	48(%rdx), %xmm3
	movups	%xmm3, 48(%rax)
	movdqu	64(%rdx), %xmm4
	movups	%xmm4, 64(%rax)
	movdqu	80(%rdx), %xmm5
	movups	%xmm5, 80(%rax)
	movdqu	96(%rdx), %xmm6
	movups	%xmm6, 96(%rax)
	movdqu	112(%rdx), %xmm7
	movups	%xmm7, 112(%rax)
	movl	128(%rdx), %edx
	movl	%edx, 128(%rax)
.L142:
	addq	$32, %rsp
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
.L165:
	.cfi_restore_state
	movl	$0, %ecx
	jmp	.L153
.L147:
	movslq	%ebp, %r11
	leaq	(%r11,%r11,4), %rax
	movq	%rax, %rdi
	salq	$10, %rdi
	movq	%rdi, 16(%rsp)
	movslq	%r15d, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	22528(%rdx,%rdi), %rax
	leaq	chains(%rip), %rcx
	addq	%rcx, %rax
	leaq	27648(%rcx), %rcx
	addq	%rdi, %rcx
	addq	%rdx, %rcx
	movl	$0, %esi
	leaq	-63(%rbx), %rdi
	jmp	.L151
	.cfi_endproc
.LFE38:
	.size	stage_peak, .-stage_peak
	.type	stage_output, @function
stage_output:
.LFB39:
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
	movl	%edi, %r13d
	movl	%esi, %r12d
	movq	%rdx, %rbp
	call	stage_input
	movq	%rax, %r14
	movslq	%r12d, %rax
	leaq	(%rax,%rax,4), %rdx
	salq	$10, %rdx
	movslq	%r13d, %rax
	imulq	$86336, %rax, %rax
	leaq	22528(%rdx,%rax), %rax
	leaq	chains(%rip), %rdx
	addq	%rdx, %rax
	movl	$0, %edx
	movl	$0, %ebx
	movl	$0, %r8d
	leaq	chains(%rip), %r11
	movslq	%r12d, %rcx
	movslq	%r13d, %r9
	leaq	(%rcx,%rcx,4), %r10
	salq	$8, %r10
	imulq	$21584, %r9, %r9
	jmp	.L177
.L176:
	addl	$1, %edx
	addq	$160, %rax
	cmpl	$32, %edx
	je	.L184
.L177:
	cmpl	$0, (%rax)
	je	.L176
	movq	%rbp, %rcx
	subq	8(%rax), %rcx
	leaq	32(%rcx), %rsi
	cmpq	$63, %rsi
	ja	.L176
	movslq	%edx, %rsi
	movq	%rcx, %r15
	negq	%r15
	cmovs	%rcx, %r15
	leaq	(%rsi,%rsi,4), %rcx
	leaq	(%r10,%rcx,8), %rcx
	addq	%r9, %rcx
	leaq	5636(%r15,%rcx), %rcx
	movslq	8(%r11,%rcx,4), %rsi
	movslq	16(%rax), %rcx
	imulq	%rsi, %rcx
	addq	%rcx, %r8
	movslq	20(%rax), %rcx
	imulq	%rsi, %rcx
	addq	%rcx, %rbx
	jmp	.L176
.L184:
	movslq	%r14d, %rdi
	addq	$16384, %r8
	sarq	$15, %r8
	subq	%r8, %rdi
	call	sat16
	movl	%eax, %r15d
	movq	%r14, %rdi
	sarq	$32, %rdi
	addq	$16384, %rbx
	sarq	$15, %rbx
	subq	%rbx, %rdi
	call	sat16
	movl	%eax, %ecx
	andl	$511, %ebp
	leaq	chains(%rip), %rdx
	movslq	%r12d, %r12
	movslq	%r13d, %r13
	salq	$9, %r12
	imulq	$10792, %r13, %r13
	leaq	(%r12,%r13), %rax
	leaq	512(%rbp,%rax), %rax
	movl	%r15d, (%rdx,%rax,8)
	movl	%ecx, 4(%rdx,%rax,8)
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
.LFE39:
	.size	stage_output, .-stage_output
	.globl	gd_model_init
	.type	gd_model_init, @function
gd_model_init:
.LFB58:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebp
	movl	%esi, %ebx
	call	build_tables
	movl	$38912, %edx
	movl	$0, %esi
	leaq	model(%rip), %rdi
	call	memset@PLT
	movl	%ebp, model(%rip)
	movl	%ebx, 4+model(%rip)
	call	model_reset
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE58:
	.size	gd_model_init, .-gd_model_init
	.globl	gd_model_set_input
	.type	gd_model_set_input, @function
gd_model_set_input:
.LFB59:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	model(%rip), %rax
	leaq	37820(%rax,%rdi,8), %rax
	movswl	%si, %edx
	movl	%edx, (%rax)
	shrl	$16, %esi
	xorl	$32768, %esi
	subl	$32768, %esi
	movl	%esi, 4(%rax)
	ret
	.cfi_endproc
.LFE59:
	.size	gd_model_set_input, .-gd_model_set_input
	.section	.rodata.str1.8,"aMS",@progbits,1
	.align 8
.LC11:
	.string	"gd_model: too many boundaries in flight\n"
	.text
	.globl	gd_model_cycle
	.type	gd_model_cycle, @function
gd_model_cycle:
.LFB60:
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
	subq	$424, %rsp
	.cfi_def_cfa_offset 480
	movl	%edi, 84(%rsp)
	movl	%esi, 8(%rsp)
	movl	%edx, %r14d
	movl	%ecx, 16(%rsp)
	movl	%r8d, 24(%rsp)
	movl	%r9d, 32(%rsp)
	movq	8+model(%rip), %r13
	leaq	-96(%r13), %rax
	movq	%rax, 88(%rsp)
	andl	$511, %eax
	leaq	model(%rip), %rdx
	movl	35772(%rdx,%rax,4), %ebx
	movl	%ebx, 140(%rsp)
	movl	model(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L189
	leaq	chains(%rip), %rdx
	leaq	(%rdx,%rax,8), %rdx
	leaq	model(%rip), %rax
	movslq	%ecx, %rcx
	leaq	(%rax,%rcx,4), %rdi
.L190:
	movzwl	18432(%rdx), %ecx
	movl	18436(%rdx), %esi
	sall	$16, %esi
	orl	%esi, %ecx
	movl	%ecx, 38652(%rax)
	addq	$86336, %rdx
	addq	$4, %rax
	cmpq	%rdi, %rax
	jne	.L190
.L189:
	movq	512(%rsp), %rax
	movl	$-1, (%rax)
	movq	520(%rsp), %rax
	movl	$0, (%rax)
	movq	528(%rsp), %rax
	movl	$0, (%rax)
	cmpl	$0, 84(%rsp)
	jne	.L411
	cmpl	$2, 35644+model(%rip)
	je	.L412
.L193:
	movl	$0, %edi
	call	temp_cycle@PLT
	cmpl	$0, model(%rip)
	jle	.L194
	leaq	60280+chains(%rip), %rbp
	movl	84(%rsp), %r12d
	leaq	-95(%r13), %r15
	andl	$511, %r15d
	jmp	.L197
.L411:
	movdqu	38652+model(%rip), %xmm0
	movaps	%xmm0, 160(%rsp)
	movdqu	38668+model(%rip), %xmm1
	movaps	%xmm1, 176(%rsp)
	movdqu	38684+model(%rip), %xmm2
	movaps	%xmm2, 192(%rsp)
	movdqu	38700+model(%rip), %xmm3
	movaps	%xmm3, 208(%rsp)
	movdqu	38716+model(%rip), %xmm4
	movaps	%xmm4, 224(%rsp)
	movdqu	38732+model(%rip), %xmm5
	movaps	%xmm5, 240(%rsp)
	movdqu	38748+model(%rip), %xmm6
	movaps	%xmm6, 256(%rsp)
	movdqu	38764+model(%rip), %xmm7
	movaps	%xmm7, 272(%rsp)
	movdqu	38780+model(%rip), %xmm0
	movaps	%xmm0, 288(%rsp)
	movdqu	38796+model(%rip), %xmm1
	movaps	%xmm1, 304(%rsp)
	movdqu	38812+model(%rip), %xmm2
	movaps	%xmm2, 320(%rsp)
	movdqu	38828+model(%rip), %xmm3
	movaps	%xmm3, 336(%rsp)
	movdqu	38844+model(%rip), %xmm4
	movaps	%xmm4, 352(%rsp)
	movdqu	38860+model(%rip), %xmm5
	movaps	%xmm5, 368(%rsp)
	movdqu	38876+model(%rip), %xmm6
	movaps	%xmm6, 384(%rsp)
	movdqu	38892+model(%rip), %xmm7
	movaps	%xmm7, 400(%rsp)
	call	model_reset
	movl	$1, %edi
	call	temp_cycle@PLT
	movdqa	160(%rsp), %xmm0
	movups	%xmm0, 38652+model(%rip)
	movdqa	176(%rsp), %xmm1
	movups	%xmm1, 38668+model(%rip)
	movdqa	192(%rsp), %xmm2
	movups	%xmm2, 38684+model(%rip)
	movdqa	208(%rsp), %xmm3
	movups	%xmm3, 38700+model(%rip)
	movdqa	224(%rsp), %xmm4
	movups	%xmm4, 38716+model(%rip)
	movdqa	240(%rsp), %xmm5
	movups	%xmm5, 38732+model(%rip)
	movdqa	256(%rsp), %xmm6
	movups	%xmm6, 38748+model(%rip)
	movdqa	272(%rsp), %xmm7
	movups	%xmm7, 38764+model(%rip)
	movdqa	288(%rsp), %xmm0
	movups	%xmm0, 38780+model(%rip)
	movdqa	304(%rsp), %xmm1
	movups	%xmm1, 38796+model(%rip)
	movdqa	320(%rsp), %xmm2
	movups	%xmm2, 38812+model(%rip)
	movdqa	336(%rsp), %xmm3
	movups	%xmm3, 38828+model(%rip)
	movdqa	352(%rsp), %xmm4
	movups	%xmm4, 38844+model(%rip)
	movdqa	368(%rsp), %xmm5
	movups	%xmm5, 38860+model(%rip)
	movdqa	384(%rsp), %xmm6
	movups	%xmm6, 38876+model(%rip)
	movdqa	400(%rsp), %xmm7
	movups	%xmm7, 38892+model(%rip)
	addq	$1, 8+model(%rip)
	movl	$0, 140(%rsp)
	jmp	.L188
.L412:
	movq	35656+model(%rip), %rax
	addq	$136, %rax
	cmpq	%r13, %rax
	jne	.L193
	movl	$0, 35644+model(%rip)
	movq	%r13, 35672+model(%rip)
	movl	$1, 35688+model(%rip)
	jmp	.L193
.L414:
	movl	$0, 16(%rbp)
	movl	$0, 0(%rbp)
	leaq	1(%r13), %rax
	movq	%rax, 35696+model(%rip)
.L195:
	cmpl	$0, 4(%rbx)
	je	.L196
	cmpq	%r13, 8(%rbx)
	jle	.L413
.L196:
	movl	(%rbx), %eax
	movb	%al, -512(%rbx,%r15)
	addl	$1, %r12d
	addq	$86336, %rbp
	cmpl	%r12d, model(%rip)
	jle	.L194
.L197:
	movq	%rbp, %rbx
	cmpl	$0, 16(%rbp)
	je	.L195
	cmpq	%r13, 24(%rbp)
	jg	.L195
	jmp	.L414
.L413:
	movl	$0, 4(%rbx)
	movl	$1, (%rbx)
	movl	%r12d, %edi
	call	temp_muted@PLT
	movl	$1, 35692+model(%rip)
	leaq	1(%r13), %rax
	movq	%rax, 35696+model(%rip)
	jmp	.L196
.L194:
	cmpl	$0, 16(%rsp)
	je	.L198
	movl	%r13d, %eax
	movl	24(%rsp), %ebx
	subl	%ebx, %eax
	movq	%r13, %r15
	subq	%rax, %r15
	movl	480(%rsp), %ebx
	andl	$65532, %ebx
	cmpl	$0, 32(%rsp)
	je	.L199
	movl	35644+model(%rip), %r12d
	testl	%r12d, %r12d
	setne	%al
	setne	%bpl
	movzbl	%bpl, %ebp
	movq	35672+model(%rip), %rsi
	movq	%rsi, 16(%rsp)
	movq	35680+model(%rip), %rdi
	movq	%rdi, 24(%rsp)
	sete	%dl
	cmpb	%al, %dl
	je	.L200
	cmpq	%rsi, %r15
	movl	$-1, %eax
	cmovl	%eax, %ebp
.L200:
	movl	$0, 160(%rsp)
	movq	512(%rsp), %rax
	movl	$0, (%rax)
	cmpl	$4095, %ebx
	jbe	.L415
	subl	$4096, %ebx
	shrl	$6, %ebx
	cmpl	model(%rip), %ebx
	jge	.L416
	movl	480(%rsp), %eax
	andl	$60, %eax
	cmpl	$40, %eax
	ja	.L220
	movl	%eax, %eax
	leaq	.L221(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L221:
	.long	.L228-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L227-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L226-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L225-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L224-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L223-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L222-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L220-.L221
	.long	.L198-.L221
	.text
.L415:
	leaq	160(%rsp), %rsi
	movl	%ebx, %edi
	call	shadow_global
	movq	%rax, %r12
	testq	%rax, %rax
	je	.L202
	movl	(%rax), %edi
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	call	merge_strobes
	andl	160(%rsp), %eax
	cmpl	$24, %ebx
	je	.L417
	cmpl	$80, %ebx
	jne	.L205
	movl	%eax, %edx
	shrl	$16, %edx
	andl	$15, %edx
	cmpl	$8, %edx
	ja	.L204
.L205:
	cmpl	$-1, %ebp
	movl	%ebp, %ebx
	cmove	504(%rsp), %ebx
	movl	%ebx, 504(%rsp)
	movq	512(%rsp), %rbx
	movl	%ebp, (%rbx)
	cmpl	$0, 504(%rsp)
	jne	.L198
	movl	%eax, (%r12)
	jmp	.L198
.L417:
	movl	%eax, %edx
	andl	$3, %edx
	cmpl	$3, %edx
	je	.L204
	movl	%eax, %edx
	xorl	$12, %edx
	testb	$12, %dl
	jne	.L205
.L204:
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	jmp	.L198
.L202:
	leal	-1024(%rbx), %eax
	cmpl	$128, %eax
	jbe	.L418
	leal	-1280(%rbx), %eax
	cmpl	$128, %eax
	ja	.L210
	shrl	$2, %eax
	addl	$41, %eax
	movl	%eax, %eax
	leaq	model(%rip), %rdx
	leaq	(%rdx,%rax,4), %rbx
.L209:
	movl	(%rbx), %edi
	movq	512(%rsp), %rax
	movl	%ebp, (%rax)
	cmpl	$-1, %ebp
	cmove	504(%rsp), %ebp
	testl	%ebp, %ebp
	jne	.L198
	movzwl	%di, %edi
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	call	merge_strobes
	cwtl
	movl	%eax, (%rbx)
	jmp	.L198
.L418:
	shrl	$2, %eax
	addl	$8, %eax
	movl	%eax, %eax
	leaq	model(%rip), %rdx
	leaq	(%rdx,%rax,4), %rbx
	jmp	.L209
.L450:
	movl	35664+model(%rip), %edi
	movq	512(%rsp), %rax
	movl	%ebp, (%rax)
	cmpl	$-1, %ebp
	cmove	504(%rsp), %ebp
	testl	%ebp, %ebp
	jne	.L198
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	call	merge_strobes
	movzwl	%ax, %eax
	movl	%eax, 35664+model(%rip)
	movl	$1, 35644+model(%rip)
	movq	8+model(%rip), %rax
	movq	%rax, 35648+model(%rip)
	addq	$1, %rax
	movq	%rax, 35672+model(%rip)
	jmp	.L198
.L213:
	movl	%eax, 0(%rbp)
	jmp	.L198
.L212:
	cmpl	$104, %ebx
	je	.L419
	cmpl	$112, %ebx
	je	.L420
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	jmp	.L198
.L419:
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	movl	$0, %edi
	call	merge_strobes
	andl	$7, %eax
	subl	$1, %eax
	cmpl	$5, %eax
	sbbl	%eax, %eax
	orl	$1, %eax
	movq	512(%rsp), %rbx
	movl	%eax, (%rbx)
	jmp	.L198
.L420:
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	movl	$0, %edi
	call	merge_strobes
	testb	$16, %al
	je	.L217
	movl	$0, 35688+model(%rip)
.L217:
	testb	$1, %al
	je	.L218
	movl	$0, 35692+model(%rip)
.L218:
	testb	$1, %ah
	je	.L198
	call	temp_irq_clear@PLT
	jmp	.L198
.L416:
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	jmp	.L198
.L228:
	movslq	%ebx, %rax
	leaq	model(%rip), %rdx
	movl	296(%rdx,%rax,4), %edi
	movq	512(%rsp), %rax
	movl	%ebp, (%rax)
	cmpl	$-1, %ebp
	cmove	504(%rsp), %ebp
	testl	%ebp, %ebp
	jne	.L198
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	call	merge_strobes
	movslq	%ebx, %rbx
	andl	$31, %eax
	leaq	model(%rip), %rdx
	movl	%eax, 296(%rdx,%rbx,4)
	jmp	.L198
.L227:
	movslq	%ebx, %rax
	leaq	model(%rip), %rdx
	movl	552(%rdx,%rax,4), %edi
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	call	merge_strobes
	andl	$2039559, %eax
	movl	%eax, %esi
	movl	%eax, 32(%rsp)
	testl	%r12d, %r12d
	jne	.L230
	movslq	26928+model(%rip), %rax
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	leaq	12(%rdx,%rax), %rdx
	movl	%ebx, %edi
	call	env_write_refused
	testl	%eax, %eax
	setne	%bpl
	movzbl	%bpl, %ebp
	movl	$1, %eax
	movq	16(%rsp), %rsi
	cmpq	%rsi, %r15
	jl	.L231
.L360:
	movq	24(%rsp), %rax
	cmpq	%rax, %r15
	jge	.L232
	movl	26928+model(%rip), %eax
	movl	$2, %edx
	cmpl	%edx, %eax
	cmovl	%edx, %eax
	cltq
	subq	$1, %rax
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	leaq	12(%rdx,%rax), %rdx
.L233:
	movl	32(%rsp), %esi
	movl	%ebx, %edi
	call	env_write_refused
	testl	%eax, %eax
	setne	%al
	movzbl	%al, %eax
.L231:
	movq	16(%rsp), %rsi
	movq	24(%rsp), %rdx
	cmpq	%rdx, %rsi
	cmovge	%rsi, %rdx
	cmpq	%rdx, %r15
	jge	.L383
	cmpl	%ebp, %eax
	jne	.L364
.L383:
	movl	%ebp, 504(%rsp)
.L234:
	movq	512(%rsp), %rax
	movl	%ebp, (%rax)
	cmpl	$0, 504(%rsp)
	jne	.L198
	movslq	%ebx, %rbx
	leaq	model(%rip), %rax
	movl	32(%rsp), %esi
	movl	%esi, 552(%rax,%rbx,4)
	jmp	.L198
.L232:
	movslq	26928+model(%rip), %rax
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	leaq	12(%rdx,%rax), %rdx
	jmp	.L233
.L364:
	movl	$-1, %ebp
	jmp	.L234
.L382:
	movl	$1, %ebp
	movl	$1, 504(%rsp)
	jmp	.L234
.L226:
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	movl	$0, %edi
	call	merge_strobes
	movl	%eax, %ebp
	movl	%eax, %r12d
	andl	$16, %r12d
	jne	.L421
	movl	%eax, %edx
	andl	$1, %edx
	andl	$1, %eax
	negl	%eax
.L351:
	movq	512(%rsp), %rsi
	movl	%eax, (%rsi)
	cmpl	$-1, %eax
	cmove	504(%rsp), %eax
	movl	%eax, 504(%rsp)
	jmp	.L239
.L421:
	movl	%ebx, %edi
	call	temp_save_refusal@PLT
	cmpl	$1, %eax
	jne	.L237
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	jmp	.L198
.L237:
	movl	%ebp, %edx
	andl	$1, %edx
	testl	%eax, %eax
	je	.L238
	movq	512(%rsp), %rax
	movl	$-1, (%rax)
.L239:
	cmpl	$0, 504(%rsp)
	jne	.L198
	testb	%dl, %dl
	jne	.L422
.L240:
	testb	$2, %bpl
	je	.L241
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$0, 60356(%rdx,%rax)
	je	.L242
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	movl	$1, 60360(%rdx,%rax)
.L241:
	testb	$8, %bpl
	jne	.L423
.L243:
	testl	%r12d, %r12d
	jne	.L424
.L246:
	testb	$32, %bpl
	je	.L198
	movl	%ebx, %edi
	call	temp_clear_hold@PLT
	jmp	.L198
.L238:
	movzbl	%dl, %eax
	negl	%eax
	jmp	.L351
.L422:
	movl	%ebx, %edi
	call	request_init
	jmp	.L240
.L242:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32844(%rdx,%rax), %esi
	movl	%ebx, %edi
	call	request_rollback
	jmp	.L241
.L423:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$0, 60312(%rdx,%rax)
	je	.L244
	movq	8+model(%rip), %rax
	leaq	2(%rax), %rdx
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rcx
	cmpq	60288(%rcx,%rax), %rdx
	jge	.L243
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 32816(%rax)
	movl	$0, 32820(%rax)
	movl	$0, 60348(%rax)
	movl	$0, 60352(%rax)
	jmp	.L243
.L244:
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 32816(%rax)
	movl	$0, 32820(%rax)
	movl	$0, 60348(%rax)
	movl	$0, 60352(%rax)
	cmpl	$0, 60280(%rax)
	je	.L243
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	$1, 60296(%rax)
	movq	8+model(%rip), %rsi
	leaq	2(%rsi), %rdx
	movq	%rdx, 60304(%rax)
	jmp	.L243
.L424:
	movl	%ebp, %esi
	shrl	$8, %esi
	andl	$7, %esi
	movl	%ebx, %edi
	call	temp_save@PLT
	jmp	.L246
.L225:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	$0, 32768(%rdx,%rax)
	jmp	.L198
.L224:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	$0, 32772(%rdx,%rax)
	jmp	.L198
.L223:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	$0, 32776(%rdx,%rax)
	jmp	.L198
.L222:
	movslq	%ebx, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	$0, 58736(%rax)
	movl	$0, 58740(%rax)
	jmp	.L198
.L220:
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	jmp	.L198
.L199:
	movq	35696+model(%rip), %rbp
	movq	35704+model(%rip), %rsi
	movq	35672+model(%rip), %r12
	movq	35680+model(%rip), %rax
	movq	%rax, 16(%rsp)
	movl	$0, 156(%rsp)
	movq	512(%rsp), %rax
	movl	$0, (%rax)
	cmpl	$4095, %ebx
	jbe	.L425
	subl	$4096, %ebx
	shrl	$6, %ebx
	cmpl	model(%rip), %ebx
	jge	.L426
	movl	480(%rsp), %ecx
	andl	$60, %ecx
	cmpl	$48, %ecx
	jg	.L263
	cmpl	$7, %ecx
	jle	.L427
	movl	$1, %eax
	salq	%cl, %rax
	movabsq	$300235680190464, %rdx
	testq	%rdx, %rax
	jne	.L370
	cmpl	$8, %ecx
	je	.L371
	cmpl	$32, %ecx
	je	.L428
.L263:
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	movl	$-1, %eax
	movl	$0, %edx
	jmp	.L250
.L425:
	leaq	156(%rsp), %rsi
	movl	%ebx, %edi
	call	shadow_global
	movq	%rax, %rdx
	testq	%rax, %rax
	je	.L429
.L248:
	movl	156(%rsp), %eax
	movl	%eax, %esi
	andl	(%rdx), %esi
	movl	%esi, %edx
	cmpl	$96, %ebx
	movl	$-1, %ecx
	cmove	%ecx, %eax
.L250:
	movq	520(%rsp), %rbx
	movl	%edx, (%rbx)
	movq	528(%rsp), %rbx
	movl	%eax, (%rbx)
.L198:
	cmpl	$0, 8(%rsp)
	jne	.L430
.L268:
	movl	26928+model(%rip), %ebx
	cmpl	$1, %ebx
	jle	.L285
	movq	8+model(%rip), %rax
	leaq	-399(%rax), %r8
	movl	$0, %eax
	leaq	model(%rip), %r9
	leaq	1632(%r9), %r11
	movl	$1, %r10d
	jmp	.L284
.L429:
	leaq	156(%rsp), %rsi
	movl	%ebx, %edi
	call	global_rw
	movq	%rax, %rdx
	testq	%rax, %rax
	jne	.L248
	leal	-1024(%rbx), %eax
	cmpl	$128, %eax
	jbe	.L431
	leal	-1280(%rbx), %eax
	cmpl	$128, %eax
	ja	.L253
	shrl	$2, %eax
	addl	$41, %eax
	movl	%eax, %eax
	leaq	model(%rip), %rdx
	leaq	(%rdx,%rax,4), %rax
.L252:
	movzwl	(%rax), %edx
	movl	$65535, %eax
	jmp	.L250
.L431:
	shrl	$2, %eax
	addl	$8, %eax
	movl	%eax, %eax
	leaq	model(%rip), %rdx
	leaq	(%rdx,%rax,4), %rax
	jmp	.L252
.L353:
	movl	35664+model(%rip), %edx
	movl	$65535, %eax
	jmp	.L250
.L255:
	movl	35688+model(%rip), %ebx
	sall	$4, %ebx
	orl	35692+model(%rip), %ebx
	leaq	160(%rsp), %rdi
	call	temp_irq_hold@PLT
	sall	$8, %eax
	movl	%eax, %edx
	orl	%ebx, %edx
	cmpq	%r12, %r15
	setge	%al
	movzbl	%al, %eax
	sall	$4, %eax
	cmpl	$0, 160(%rsp)
	je	.L256
	orb	$1, %ah
.L256:
	testb	$1, 35712+model(%rip)
	je	.L250
	orl	35768+model(%rip), %ebp
	jne	.L250
	orl	$1, %eax
	jmp	.L250
.L258:
	testb	$1, 35712+model(%rip)
	je	.L368
	orl	35768+model(%rip), %ebp
	jne	.L369
	cmpl	$128, %ebx
	setne	%al
	movzbl	%al, %eax
	sall	$5, %eax
	movl	model(%rip), %r8d
	movslq	%eax, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rcx
	leaq	60280(%rcx,%rdx), %rsi
	movl	$0, %ecx
	movl	$0, %edx
	movl	$1, %edi
	jmp	.L260
.L259:
	addq	$1, %rcx
	addq	$86336, %rsi
	cmpq	$32, %rcx
	je	.L432
.L260:
	leal	(%rax,%rcx), %r9d
	cmpl	%r9d, %r8d
	jle	.L259
	cmpl	$0, (%rsi)
	je	.L259
	movl	%edi, %r9d
	sall	%cl, %r9d
	orl	%r9d, %edx
	jmp	.L259
.L432:
	movl	$-1, %eax
	jmp	.L250
.L261:
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	movl	$-1, %eax
	movl	$0, %edx
	jmp	.L250
.L426:
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	movl	$-1, %eax
	movl	$0, %edx
	jmp	.L250
.L427:
	testl	%ecx, %ecx
	je	.L265
	cmpl	$4, %ecx
	jne	.L263
	movslq	%ebx, %rbx
	leaq	model(%rip), %rax
	movl	552(%rax,%rbx,4), %edx
	movl	$2039559, %eax
	jmp	.L250
.L265:
	movslq	%ebx, %rbx
	leaq	model(%rip), %rax
	movl	296(%rax,%rbx,4), %edx
	movl	$31, %eax
	jmp	.L250
.L428:
	movslq	%ebx, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	60336(%rdx,%rax), %edx
	movl	35712+model(%rip), %ecx
	shrl	%ecx
	cmpq	%rsi, %r15
	setge	%al
	movzbl	%al, %eax
	andl	%ecx, %eax
	negl	%eax
	jmp	.L250
.L368:
	movl	$0, %eax
	movl	$0, %edx
	jmp	.L250
.L369:
	movl	$0, %eax
	movl	$0, %edx
	jmp	.L250
.L370:
	movl	$0, %eax
	movl	$0, %edx
	jmp	.L250
.L371:
	movl	$-1, %eax
	movl	$0, %edx
	jmp	.L250
.L380:
	movl	$-1, %eax
	movl	$1195638785, %edx
	jmp	.L250
.L381:
	movl	$-1, %eax
	movl	$0, %edx
	jmp	.L250
.L430:
	movq	8+model(%rip), %rax
	leaq	32(%rax), %rbx
	movl	84(%rsp), %r9d
	cmpl	$1, 35644+model(%rip)
	je	.L433
.L269:
	cmpl	$0, model(%rip)
	jle	.L270
	leaq	32828+chains(%rip), %rbp
	movl	84(%rsp), %r15d
	leaq	model(%rip), %r12
	movq	%r13, 8(%rsp)
	movl	%r9d, 16(%rsp)
	jmp	.L273
.L433:
	cmpq	35648+model(%rip), %rax
	setg	%r9b
	movzbl	%r9b, %r9d
	jmp	.L269
.L448:
	movl	16(%r13), %esi
	movl	%r15d, %edi
	call	request_rollback
	testl	%eax, %eax
	je	.L272
	movl	$1, 27484(%r13)
	jmp	.L272
.L449:
	movq	8(%rsp), %r13
	movl	16(%rsp), %r9d
.L270:
	movq	8+model(%rip), %rax
	addq	$1, %rax
	movq	%rax, 35704+model(%rip)
	movl	35640+model(%rip), %esi
	cmpl	$32, %esi
	je	.L434
	leaq	model(%rip), %r11
	leal	1(%rsi), %eax
	movl	%eax, 35640+model(%rip)
	movslq	%esi, %rsi
	movq	%rsi, %r8
	salq	$4, %r8
	leaq	(%r8,%rsi), %rdx
	salq	$4, %rdx
	leaq	26936(%r11,%rdx), %r10
	movl	$34, %ecx
	movl	$0, %eax
	movq	%r10, %rdi
	rep stosq
	movq	%rbx, 26936(%r11,%rdx)
	movl	%r9d, 26944(%r11,%rdx)
	testl	%r9d, %r9d
	je	.L268
	movl	model(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L276
	movq	%r11, %rax
	movslq	%ecx, %rcx
	leaq	0(,%rcx,4), %rsi
	leaq	(%r11,%rsi), %r8
	movl	26928+model(%rip), %edi
	subl	$1, %edi
	movslq	%edi, %rdi
	imulq	$816, %rdi, %rdi
.L277:
	movl	552(%rax), %ecx
	xorl	1364(%rax,%rdi), %ecx
	testl	$2039559, %ecx
	setne	%cl
	movzbl	%cl, %ecx
	movl	%ecx, 26948(%rax,%rdx)
	addq	$4, %rax
	cmpq	%r8, %rax
	jne	.L277
	movl	26928+model(%rip), %r8d
	leal	-1(%r8), %eax
	cltq
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdi
	addq	%rax, %rdi
	movl	808+model(%rip), %eax
	xorl	1620(%rdi), %eax
	testl	$987135, %eax
	setne	%dl
	movzbl	%dl, %edx
	movl	$0, %eax
.L278:
	movl	1108(%rax,%rdi), %ecx
	movl	%ecx, 160(%rsp,%rax)
	addq	$4, %rax
	cmpq	%rsi, %rax
	jne	.L278
.L345:
	cmpl	$32, %r8d
	je	.L435
.L279:
	movl	26928+model(%rip), %r8d
	movslq	%r8d, %rax
	addq	$1, %rax
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdi
	addq	%rax, %rdi
	movq	%rbx, (%rdi)
	movl	$1, 8(%rdi)
	leaq	12(%rdi), %rax
	movq	16+model(%rip), %rcx
	movq	%rcx, 12(%rdi)
	movq	808+model(%rip), %rcx
	movq	%rcx, 804(%rdi)
	addq	$20, %rdi
	andq	$-8, %rdi
	subq	%rdi, %rax
	leaq	16+model(%rip), %rsi
	subq	%rax, %rsi
	leal	800(%rax), %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	addl	$1, %r8d
	movl	%r8d, 26928+model(%rip)
	movl	%edx, %edi
	call	temp_grid_applied@PLT
	cmpl	$0, model(%rip)
	jle	.L281
	movl	$0, %ebx
	leaq	model(%rip), %rbp
.L282:
	movl	%ebx, %edi
	movslq	%ebx, %rdx
	movl	26928(%rbp), %eax
	subl	$1, %eax
	cltq
	imulq	$204, %rax, %rax
	leaq	272(%rdx,%rax), %rax
	movl	20(%rbp,%rax,4), %edx
	movl	160(%rsp,%rbx,4), %esi
	call	temp_ctrl_applied@PLT
	addq	$1, %rbx
	cmpl	%ebx, 0(%rbp)
	jg	.L282
.L281:
	movzwl	35664+model(%rip), %eax
	movl	%eax, 35668+model(%rip)
	movl	$2, 35644+model(%rip)
	movq	8+model(%rip), %rax
	movq	%rax, 35656+model(%rip)
	addq	$1, %rax
	movq	%rax, 35680+model(%rip)
	jmp	.L268
.L434:
	movq	stderr@GOTPCREL(%rip), %rax
	movq	(%rax), %rcx
	movl	$40, %edx
	movl	$1, %esi
	leaq	.LC11(%rip), %rdi
	call	fwrite@PLT
	jmp	.L268
.L435:
	leaq	816+model(%rip), %rax
	leaq	25296(%rax), %r8
.L280:
	leaq	816(%rax), %rsi
	movl	$102, %ecx
	movq	%rax, %rdi
	rep movsq
	addq	$816, %rax
	cmpq	%r8, %rax
	jne	.L280
	movl	$31, 26928+model(%rip)
	jmp	.L279
.L287:
	leaq	816+model(%rip), %rax
	leal	-2(%rbx), %edx
	imulq	$816, %rdx, %rdx
	addq	%r11, %rdx
.L283:
	leaq	816(%rax), %rsi
	movl	$102, %ecx
	movq	%rax, %rdi
	rep movsq
	addq	$816, %rax
	cmpq	%rdx, %rax
	jne	.L283
.L288:
	subl	$1, %ebx
	movl	%r10d, %eax
	cmpl	$1, %ebx
	je	.L436
	movl	%ebx, (%rsp)
.L284:
	cmpq	1632(%r9), %r8
	jle	.L286
	cmpl	$1, %ebx
	jg	.L287
	jmp	.L288
.L436:
	movl	$1, 26928+model(%rip)
.L285:
	movl	model(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L437
	leaq	model(%rip), %rax
	movq	%r13, %rsi
	andl	$511, %esi
	leaq	chains(%rip), %rdx
	leaq	(%rdx,%rsi,8), %rdx
	movslq	%ecx, %rcx
	leaq	(%rax,%rcx,8), %rcx
	jmp	.L291
.L289:
	movl	$0, (%rdx)
	movl	$0, 4(%rdx)
.L290:
	addq	$8, %rax
	addq	$86336, %rdx
	cmpq	%rcx, %rax
	je	.L438
.L291:
	testl	%r14d, %r14d
	je	.L289
	movq	37820(%rax), %rsi
	movq	%rsi, (%rdx)
	jmp	.L290
.L286:
	testb	%al, %al
	je	.L285
	movl	(%rsp), %eax
	movl	%eax, 26928+model(%rip)
	jmp	.L285
.L438:
	movq	%r13, %rdx
	andl	$511, %edx
	testl	%r14d, %r14d
	setne	%cl
	movzbl	%cl, %ecx
	leaq	model(%rip), %rax
	movl	%ecx, 35772(%rax,%rdx,4)
	movl	84(%rsp), %ebx
	leaq	-2(%r13), %rbp
.L295:
	movq	%rbp, %rdx
	movl	$0, %esi
	movl	%ebx, %edi
	call	stage_peak
	addl	$1, %ebx
	movl	model(%rip), %eax
	cmpl	%ebx, %eax
	jg	.L295
	testl	%eax, %eax
	jle	.L300
	movl	84(%rsp), %ebx
	leaq	-34(%r13), %rbp
.L297:
	movq	%rbp, %rdx
	movl	$0, %esi
	movl	%ebx, %edi
	call	stage_output
	addl	$1, %ebx
	movl	model(%rip), %eax
	cmpl	%ebx, %eax
	jg	.L297
	testl	%eax, %eax
	jle	.L300
	movl	84(%rsp), %ebx
	leaq	-36(%r13), %rbp
.L299:
	movq	%rbp, %rdx
	movl	$1, %esi
	movl	%ebx, %edi
	call	stage_peak
	addl	$1, %ebx
	movl	model(%rip), %eax
	cmpl	%ebx, %eax
	jg	.L299
	testl	%eax, %eax
	jle	.L300
	leaq	-68(%r13), %r15
	movq	%r15, %r11
	andl	$511, %r11d
	leaq	0(,%r11,8), %rax
	leaq	chains(%rip), %rbx
	addq	%rax, %rbx
	leaq	32768+chains(%rip), %r12
	movq	%r11, %r14
	subq	%rax, %r14
	movl	84(%rsp), %ebp
	movq	%r13, (%rsp)
	movq	%r11, %r13
	jmp	.L311
.L440:
	movl	(%rbx), %esi
	movl	4(%rbx), %edx
	movl	%esi, %eax
	imull	%esi, %eax
	movl	%edx, %ecx
	imull	%edx, %ecx
	addl	%ecx, %eax
	movl	$2147483647, %ecx
	cmpl	%ecx, %eax
	cmova	%ecx, %eax
.L302:
	movl	%esi, 12288(%r8)
	movl	%edx, 12292(%r8)
	movl	%eax, -16384(%r12,%r13,4)
	addl	$1, %ebp
	addq	$86336, %rbx
	addq	$86336, %r12
	cmpl	%ebp, model(%rip)
	jle	.L439
.L311:
	movq	%r15, %rdx
	movl	$1, %esi
	movl	%ebp, %edi
	call	stage_output
	movq	%r15, %rdi
	call	settings_at
	movq	%rbx, %r8
	movb	$0, 58744(%rbx,%r14)
	movslq	%ebp, %rdx
	testb	$2, 280(%rax,%rdx,4)
	je	.L440
	movl	8192(%rbx), %esi
	movl	8196(%rbx), %edx
	movl	%esi, %edi
	imull	%esi, %edi
	movl	%edx, %ecx
	imull	%edx, %ecx
	addl	%ecx, %edi
	movzwl	12(%rax), %r10d
	movq	%r10, %r9
	imulq	%r10, %r9
	movl	%edi, %ecx
	movl	$2147483647, %eax
	cmpl	%eax, %edi
	cmovbe	%edi, %eax
	cmpq	%rcx, %r9
	jnb	.L302
	movl	$32, %ecx
	testl	%edi, %edi
	je	.L304
	js	.L375
	movl	84(%rsp), %ecx
	movl	%edi, %eax
.L305:
	addl	$1, %ecx
	addl	%eax, %eax
	jns	.L305
.L304:
	movl	%ecx, %eax
	shrl	$31, %eax
	addl	%eax, %ecx
	movl	%ecx, %r11d
	sarl	%r11d
	andl	$-2, %ecx
	sall	%cl, %edi
	shrl	$25, %edi
	movl	%edi, %eax
	leaq	rsqrt_table(%rip), %rdi
	movl	(%rdi,%rax,4), %eax
	imulq	%r10, %rax
	movl	$17, %ecx
	subl	%r11d, %ecx
	shrq	%cl, %rax
	movl	$32767, %ecx
	cmpq	%rcx, %rax
	cmovg	%rcx, %rax
	movslq	%esi, %rsi
	imulq	%rax, %rsi
	sarq	$15, %rsi
	movslq	%edx, %rdx
	imulq	%rax, %rdx
	sarq	$15, %rdx
	movl	(%r12), %eax
	cmpl	$-1, %eax
	je	.L310
	addl	$1, %eax
	movl	%eax, (%r12)
.L310:
	movb	$1, 58744(%r8,%r14)
	movl	$2147483647, %eax
	cmpq	%rax, %r9
	cmovbe	%r9, %rax
	jmp	.L302
.L375:
	movl	84(%rsp), %ecx
	jmp	.L304
.L439:
	movq	(%rsp), %r13
	leaq	-95(%r13), %r15
	cmpl	$0, 35640+model(%rip)
	jle	.L312
.L344:
	leaq	26948+model(%rip), %rbp
	leaq	260(%rbp), %r12
	jmp	.L313
.L314:
	movl	35640+model(%rip), %r8d
	cmpl	$1, %r8d
	jle	.L441
	leaq	26936+model(%rip), %rax
	leal	-2(%r8), %ecx
	movq	%rcx, %rdx
	salq	$4, %rdx
	addq	%rcx, %rdx
	salq	$4, %rdx
	addq	%r12, %rdx
.L316:
	leaq	272(%rax), %rsi
	movl	$34, %ecx
	movq	%rax, %rdi
	rep movsq
	addq	$272, %rax
	cmpq	%rdx, %rax
	jne	.L316
	subl	$1, %r8d
	movl	%r8d, 35640+model(%rip)
.L313:
	movq	26936+model(%rip), %rax
	cmpq	%r15, %rax
	jg	.L312
	jne	.L314
	cmpl	$0, model(%rip)
	jle	.L314
	movl	$0, %ebx
.L315:
	movl	0(%rbp,%rbx,4), %esi
	movl	%ebx, %edi
	call	bank_boundary
	addq	$1, %rbx
	cmpl	%ebx, model(%rip)
	jg	.L315
	jmp	.L314
.L441:
	subl	$1, %r8d
	movl	%r8d, 35640+model(%rip)
	testl	%r8d, %r8d
	jg	.L313
.L312:
	movl	model(%rip), %ecx
	testl	%ecx, %ecx
	jle	.L342
	movq	%r15, %rax
	andl	$511, %eax
	leaq	chains(%rip), %rdx
	leaq	12288(%rdx,%rax,8), %rbx
	movq	%rbx, 56(%rsp)
	leaq	58744(%rdx,%rax), %rax
	movq	%rax, 48(%rsp)
	leaq	32772(%rdx), %rbx
	movl	84(%rsp), %eax
	movl	%eax, (%rsp)
	movq	$0, 96(%rsp)
	movq	%rdx, %r14
	movq	%r15, %rax
	andl	$511, %eax
	addq	$8940, %rax
	movq	%rax, 120(%rsp)
	movl	%ecx, 104(%rsp)
	movq	%r15, 8(%rsp)
	movq	%rbx, %r15
	jmp	.L341
.L443:
	movslq	%ebx, %rdx
	imulq	$1431655766, %rdx, %rdx
	shrq	$32, %rdx
	movl	%ebx, %eax
	sarl	$31, %eax
	subl	%eax, %edx
	movslq	%edx, %rax
	movq	8(%rsp), %rcx
	subq	%rax, %rcx
	movq	%rcx, %rax
	andl	$511, %eax
	movq	40(%rsp), %rsi
	leaq	1536(%rax,%rsi), %rax
	movl	(%r14,%rax,8), %esi
	movl	4(%r14,%rax,8), %eax
	leal	(%rdx,%rdx,2), %edi
	movl	%ebx, %edx
	subl	%edi, %edx
	movslq	%edx, %rdx
	subq	%rdx, %rcx
.L322:
	andl	$511, %ecx
	movq	24(%rsp), %rdi
	leaq	4096(%rcx,%rdi), %rdx
	movl	(%r14,%rdx,4), %edx
	movzbl	16(%rsp), %ecx
	salq	%cl, %rdx
	movl	$2147483647, %ecx
	cmpq	%rcx, %rdx
	cmova	%rcx, %rdx
	leaq	(%r15,%rbp), %rcx
	movq	%rdx, %rdi
	shrq	$25, %rdi
	movslq	%edi, %rdi
	addq	%rdi, %rcx
	leaq	(%r14,%rcx,8), %r8
	movswq	(%r8), %rdi
	shrq	$15, %rdx
	andl	$1023, %edx
	movswq	4(%r8), %rcx
	imulq	%rdx, %rcx
	sarq	$10, %rcx
	addq	%rcx, %rdi
	movswq	2(%r8), %rcx
	movswq	6(%r8), %r8
	imulq	%r8, %rdx
	sarq	$10, %rdx
	addq	%rcx, %rdx
	movslq	%esi, %rsi
	cltq
	movq	%rdi, %rcx
	imulq	%rsi, %rcx
	movq	%rdx, %r8
	imulq	%rax, %r8
	subq	%r8, %rcx
	addq	%rcx, %r12
	imulq	%rsi, %rdx
	imulq	%rax, %rdi
	addq	%rdi, %rdx
	addq	%rdx, %r13
	addl	$1, %ebx
	addq	$64, %rbp
	cmpl	$16, %ebx
	je	.L442
.L330:
	cmpl	$11, %ebx
	jle	.L443
	cmpl	$12, %ebx
	je	.L444
	cmpl	$13, %ebx
	je	.L445
	cmpl	$14, %ebx
	je	.L446
	movq	88(%rsp), %rsi
	movl	108(%rsp), %edi
	call	neighbor_sample
	movl	%eax, %esi
	shrq	$32, %rax
	movq	88(%rsp), %rcx
	jmp	.L322
.L444:
	movq	8(%rsp), %rsi
	movl	136(%rsp), %edi
	call	neighbor_sample
	movl	%eax, %esi
	shrq	$32, %rax
	movq	8(%rsp), %rcx
	jmp	.L322
.L445:
	movq	88(%rsp), %rsi
	movl	136(%rsp), %edi
	call	neighbor_sample
	movl	%eax, %esi
	shrq	$32, %rax
	movq	88(%rsp), %rcx
	jmp	.L322
.L446:
	movq	8(%rsp), %rsi
	movl	108(%rsp), %edi
	call	neighbor_sample
	movl	%eax, %esi
	shrq	$32, %rax
	movq	8(%rsp), %rcx
	jmp	.L322
.L442:
	movq	128(%rsp), %r15
	addq	$8192, %r12
	sarq	$14, %r12
	addq	$8192, %r13
	sarq	$14, %r13
	movq	%r12, %rdi
	call	sat16
	movl	%eax, %ebx
	movq	%r13, %rdi
	call	sat16
	movl	%eax, %edx
	movslq	%ebx, %rax
	cmpq	%r12, %rax
	je	.L447
.L335:
	movq	112(%rsp), %rsi
	movl	(%rsi), %eax
	cmpl	$-1, %eax
	je	.L336
	addl	$1, %eax
	movl	%eax, (%rsi)
.L336:
	movq	32(%rsp), %rax
	movb	$1, 512(%rax)
.L320:
	movq	%r15, %rcx
	movslq	%ebx, %rax
	movslq	%edx, %rsi
	imulq	%rax, %rax
	imulq	%rsi, %rsi
	addq	%rsi, %rax
	sarq	$16, %rax
	movl	%eax, %eax
	addq	27548(%r15), %rax
	movq	%rax, 27548(%r15)
	movl	$4294967295, %esi
	cmpq	%rax, %rsi
	jb	.L337
	movq	%rax, %rsi
.L337:
	movq	%rsi, 27548(%rcx)
	movq	32(%rsp), %rax
	cmpb	$0, (%rax)
	je	.L338
	movl	27556(%rcx), %eax
	cmpl	$131070, %eax
	ja	.L338
	addl	$1, %eax
	movl	%eax, 27556(%rcx)
.L338:
	movq	32(%rsp), %rax
	cmpb	$0, 512(%rax)
	je	.L339
	movl	27560(%rcx), %eax
	cmpl	$131070, %eax
	ja	.L339
	addl	$1, %eax
	movl	%eax, 27560(%rcx)
.L339:
	movslq	(%rsp), %rax
	movq	64(%rsp), %rsi
	testb	$1, 280(%rsi,%rax,4)
	je	.L377
	leaq	model(%rip), %rax
	movq	120(%rsp), %rsi
	movl	12(%rax,%rsi,4), %eax
	testl	%eax, %eax
	je	.L378
	movq	32(%rsp), %rax
	cmpb	$0, 1024(%rax)
	jne	.L379
	movl	%ebx, %eax
	jmp	.L340
.L447:
	movslq	%edx, %rax
	cmpq	%r13, %rax
	jne	.L335
	jmp	.L320
.L377:
	movl	84(%rsp), %eax
	movl	%eax, %edx
.L340:
	movq	72(%rsp), %rbx
	movl	%eax, 6144(%rbx)
	movl	%edx, 6148(%rbx)
	addl	$1, (%rsp)
	movl	(%rsp), %eax
	addq	$86336, 56(%rsp)
	addq	$86336, 48(%rsp)
	addq	$86336, %r15
	addq	$10792, 96(%rsp)
	movl	104(%rsp), %ebx
	cmpl	%ebx, %eax
	je	.L342
.L341:
	movq	8(%rsp), %rdi
	call	settings_at
	movq	%rax, %rdi
	movq	%rax, 64(%rsp)
	movq	56(%rsp), %rsi
	movq	%rsi, 72(%rsp)
	movl	(%rsi), %ebx
	movl	4(%rsi), %edx
	movq	48(%rsp), %rax
	movq	%rax, 32(%rsp)
	movb	$0, 512(%rax)
	movl	(%rsp), %esi
	movslq	%esi, %rax
	testb	$4, 280(%rdi,%rax,4)
	je	.L320
	movq	%r15, 112(%rsp)
	cmpl	$0, 20(%r15)
	je	.L320
	movl	536(%rdi,%rax,4), %ecx
	movl	%ecx, %eax
	andl	$7, %eax
	movl	%eax, 16(%rsp)
	movl	%ecx, %eax
	sall	$19, %eax
	sarl	$27, %eax
	addl	%esi, %eax
	movl	104(%rsp), %ebx
	cltd
	idivl	%ebx
	leal	(%rdx,%rbx), %eax
	cltd
	idivl	%ebx
	movl	%edx, 136(%rsp)
	sall	$11, %ecx
	sarl	$27, %ecx
	leal	(%rcx,%rsi), %eax
	cltd
	idivl	%ebx
	leal	(%rdx,%rbx), %eax
	cltd
	idivl	%ebx
	movl	%edx, 108(%rsp)
	movslq	8(%r15), %rbp
	salq	$10, %rbp
	movl	84(%rsp), %ebx
	movl	$0, %r13d
	movl	$0, %r12d
	movslq	%esi, %rax
	imulq	$10792, %rax, %rsi
	movq	%rsi, 40(%rsp)
	imulq	$21584, %rax, %rax
	movq	%rax, 24(%rsp)
	movq	96(%rsp), %rax
	addq	$4226, %rax
	movq	%r15, 128(%rsp)
	movq	%rax, %r15
	jmp	.L330
.L378:
	movl	%eax, %edx
	jmp	.L340
.L379:
	movl	84(%rsp), %eax
	movl	%eax, %edx
	jmp	.L340
.L437:
	movq	%r13, %rdx
	andl	$511, %edx
	testl	%r14d, %r14d
	setne	%cl
	movzbl	%cl, %ecx
	leaq	model(%rip), %rax
	movl	%ecx, 35772(%rax,%rdx,4)
.L300:
	leaq	-95(%r13), %r15
	cmpl	$0, 35640+model(%rip)
	jg	.L344
.L342:
	addq	$1, 8+model(%rip)
.L188:
	movl	140(%rsp), %eax
	addq	$424, %rsp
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
.L276:
	.cfi_restore_state
	movl	26928+model(%rip), %r8d
	leal	-1(%r8), %eax
	cltq
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	movl	1620(%rdx,%rax), %eax
	xorl	808+model(%rip), %eax
	testl	$987135, %eax
	setne	%dl
	movzbl	%dl, %edx
	jmp	.L345
.L271:
	movl	%eax, 27508(%r13)
	movl	27500(%r13), %eax
	movl	%eax, 27512(%r13)
	movl	27504(%r13), %eax
	movl	%eax, 27516(%r13)
	movq	$0, 27492(%r13)
	movl	$0, 27500(%r13)
	movl	$0, 27504(%r13)
.L346:
	movl	$1, 27456(%r13)
	movq	8(%r12), %rax
	addq	$4, %rax
	movq	%rax, 27460(%r13)
	cmpl	$0, 0(%r13)
	jne	.L448
.L272:
	addl	$1, %r15d
	addq	$86336, %rbp
	cmpl	(%r12), %r15d
	jge	.L449
.L273:
	movq	%rbp, %r13
	movq	27492(%rbp), %rax
	movl	35744(%r12), %edx
	cmpq	%rax, %rdx
	jb	.L271
	movl	27500(%rbp), %edx
	movzwl	35752(%r12), %ecx
	cmpl	%edx, %ecx
	jb	.L271
	movl	27504(%rbp), %ecx
	movzwl	35748(%r12), %esi
	movl	%eax, 27508(%rbp)
	movl	%edx, 27512(%rbp)
	movl	%ecx, 27516(%rbp)
	movq	$0, 27492(%rbp)
	movl	$0, 27500(%rbp)
	movl	$0, 27504(%rbp)
	cmpl	%ecx, %esi
	jnb	.L272
	jmp	.L346
.L210:
	cmpl	$8, %ebx
	je	.L450
	leaq	160(%rsp), %rsi
	movl	%ebx, %edi
	call	global_rw
	movq	%rax, %rbp
	testq	%rax, %rax
	je	.L212
	movl	(%rax), %edi
	movl	496(%rsp), %edx
	movl	488(%rsp), %esi
	call	merge_strobes
	cmpl	$48, %ebx
	jne	.L213
	testb	$3, %al
	jne	.L213
	movq	512(%rsp), %rax
	movl	$1, (%rax)
	jmp	.L198
.L230:
	movq	16(%rsp), %rax
	cmpq	%rax, %r15
	jl	.L350
	movl	$1, %ebp
	movl	$1, 504(%rsp)
	jmp	.L234
.L253:
	cmpq	%rbp, %r15
	setl	%bpl
	movzbl	%bpl, %ebp
	cmpl	$132, %ebx
	jg	.L261
	cmpl	$103, %ebx
	jle	.L451
	leal	-104(%rbx), %eax
	cmpl	$28, %eax
	ja	.L261
	movl	%eax, %eax
	leaq	.L356(%rip), %rdx
	movslq	(%rdx,%rax,4), %rax
	addq	%rdx, %rax
	jmp	*%rax
	.section	.rodata
	.align 4
	.align 4
.L356:
	.long	.L381-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L357-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L255-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L357-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L258-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L261-.L356
	.long	.L258-.L356
	.text
.L451:
	cmpl	$8, %ebx
	je	.L353
	jle	.L452
	cmpl	$12, %ebx
	jne	.L261
	cmpl	$0, 35644+model(%rip)
	setne	%dl
	movzbl	%dl, %edx
	sall	$16, %edx
	orl	35668+model(%rip), %edx
	movq	16(%rsp), %rax
	cmpq	%rax, %r15
	movl	$65535, %ecx
	movl	$0, %eax
	cmovl	%eax, %ecx
	cmpq	%r12, %r15
	setge	%al
	movzbl	%al, %eax
	sall	$16, %eax
	orl	%ecx, %eax
	jmp	.L250
.L452:
	testl	%ebx, %ebx
	je	.L380
	cmpl	$4, %ebx
	jne	.L261
	movl	4+model(%rip), %edx
	sall	$8, %edx
	orl	model(%rip), %edx
	movl	$1023, %eax
	jmp	.L250
.L357:
	movl	$0, %eax
	movl	$0, %edx
	jmp	.L250
.L350:
	testl	%r12d, %r12d
	je	.L382
	movl	$1, %ebp
	jmp	.L360
	.cfi_endproc
.LFE60:
	.size	gd_model_cycle, .-gd_model_cycle
	.globl	gd_model_output
	.type	gd_model_output, @function
gd_model_output:
.LFB61:
	.cfi_startproc
	movslq	%edi, %rdi
	leaq	model(%rip), %rax
	movl	38652(%rax,%rdi,4), %eax
	ret
	.cfi_endproc
.LFE61:
	.size	gd_model_output, .-gd_model_output
	.globl	gd_model_cycle_count
	.type	gd_model_cycle_count, @function
gd_model_cycle_count:
.LFB62:
	.cfi_startproc
	movl	8+model(%rip), %eax
	ret
	.cfi_endproc
.LFE62:
	.size	gd_model_cycle_count, .-gd_model_cycle_count
	.globl	gd_model_build_ready
	.type	gd_model_build_ready, @function
gd_model_build_ready:
.LFB63:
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
	subq	$40, %rsp
	.cfi_def_cfa_offset 96
	movslq	%edi, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	32784(%rax), %ebp
	movl	32808(%rax), %eax
	movl	%eax, 4(%rsp)
	cmpl	$1, %eax
	jne	.L474
	movl	%edi, %r14d
	movslq	%edi, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %r9
	leaq	58384(%r9,%rdx), %r15
	movslq	%ebp, %rax
	leaq	(%rax,%rax,4), %rcx
	salq	$6, %rcx
	leaq	32848(%rdx,%rcx), %r8
	addq	%r9, %r8
	movl	$40, %ecx
	movq	%r8, %rdi
	movq	%r15, %rsi
	rep movsq
	salq	$13, %rax
	leaq	33808(%rdx,%rax), %r12
	addq	%r9, %r12
	movl	$0, %r13d
	movq	%r15, 8(%rsp)
	movl	%ebp, 16(%rsp)
	movl	%r14d, 20(%rsp)
	movl	%r13d, %r14d
	jmp	.L457
.L458:
	addq	$4, %rax
	cmpq	$160, %rax
	je	.L477
.L459:
	leaq	column_order(%rip), %rdx
	movl	(%rdx,%rax), %edx
	leaq	column_branch(%rip), %r11
	cmpl	%r14d, (%r11,%rax)
	jne	.L458
	movslq	(%r8,%rax,2), %rdi
	movslq	%edx, %rdx
	movq	%rdx, %r9
	salq	$6, %r9
	addq	%r9, %rdx
	addq	%rsi, %rdx
	leaq	power_table(%rip), %r11
	movl	(%r11,%rdx,4), %r10d
	movq	%rdi, %rdx
	imulq	%r10, %rdx
	addq	%rdx, %rcx
	movslq	4(%r8,%rax,2), %rdx
	imulq	%rdx, %r10
	addq	%r10, %rbp
	addq	%rsi, %r9
	leaq	power_delta(%rip), %r10
	movslq	(%r10,%r9,4), %r9
	imulq	%r9, %rdi
	addq	%rdi, %r12
	imulq	%r9, %rdx
	addq	%rdx, %r15
	movl	4(%rsp), %edi
	jmp	.L458
.L477:
	testl	%edi, %edi
	je	.L478
	addq	$67108864, %rcx
	sarq	$27, %rcx
	movq	%rcx, %rdi
	call	sat16
	movw	%ax, 0(%r13,%rbx,8)
	leaq	67108864(%rbp), %rdi
	sarq	$27, %rdi
	call	sat16
	movw	%ax, 2(%r13,%rbx,8)
	leaq	67108864(%r12), %rdi
	sarq	$27, %rdi
	call	sat16
	movw	%ax, 4(%r13,%rbx,8)
	leaq	67108864(%r15), %rdi
	sarq	$27, %rdi
	call	sat16
	movw	%ax, 6(%r13,%rbx,8)
.L461:
	addq	$1, %rbx
	cmpq	$64, %rbx
	je	.L470
.L472:
	movl	$0, %eax
	movl	$0, %edi
	movl	$0, %r15d
	movl	$0, %r12d
	movl	$0, %ebp
	movl	$0, %ecx
	movslq	%ebx, %rsi
	movq	8(%rsp), %r8
	jmp	.L459
.L478:
	movw	$0, 2(%r13,%rbx,8)
	movw	$0, 0(%r13,%rbx,8)
	movw	$0, 6(%r13,%rbx,8)
	movw	$0, 4(%r13,%rbx,8)
	jmp	.L461
.L470:
	movq	24(%rsp), %r12
	addl	$1, %r14d
	addq	$512, %r12
	cmpl	$16, %r14d
	je	.L471
.L457:
	movq	%r12, %r13
	movl	$0, %ebx
	movq	%r12, 24(%rsp)
	jmp	.L472
.L471:
	movl	16(%rsp), %ebp
	movl	20(%rsp), %r14d
	leaq	chains(%rip), %rcx
	movslq	%ebp, %rbp
	movslq	%r14d, %rax
	imulq	$21584, %rax, %rdx
	addq	%rbp, %rdx
	imulq	$86336, %rax, %rax
	addq	%rcx, %rax
	movl	58728(%rax), %esi
	movl	%esi, 58704(%rcx,%rdx,4)
	movl	58732(%rax), %eax
	movl	%eax, 58716(%rcx,%rdx,4)
	testl	%eax, %eax
	jne	.L479
.L473:
	movslq	%r14d, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	addq	%rdx, %rax
	movl	$2, 32808(%rax)
	movl	$1, 32796(%rax)
	movl	32832(%rax), %edx
	movl	%edx, 32836(%rax)
	movl	$0, %eax
.L455:
	addq	$40, %rsp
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
.L479:
	.cfi_restore_state
	movl	%r14d, %edi
	call	temp_step_built@PLT
	jmp	.L473
.L474:
	movl	$-1, %eax
	jmp	.L455
	.cfi_endproc
.LFE63:
	.size	gd_model_build_ready, .-gd_model_build_ready
	.globl	gd_model_init_request
	.type	gd_model_init_request, @function
gd_model_init_request:
.LFB64:
	.cfi_startproc
	subq	$8, %rsp
	.cfi_def_cfa_offset 16
	call	request_init
	addq	$8, %rsp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE64:
	.size	gd_model_init_request, .-gd_model_init_request
	.globl	gd_model_coef
	.type	gd_model_coef, @function
gd_model_coef:
.LFB65:
	.cfi_startproc
	leaq	model(%rip), %rax
	movslq	%edi, %rdi
	movl	%esi, 38332(%rax,%rdi,8)
	movl	%edx, 38336(%rax,%rdi,8)
	ret
	.cfi_endproc
.LFE65:
	.size	gd_model_coef, .-gd_model_coef
	.globl	gd_model_image
	.type	gd_model_image, @function
gd_model_image:
.LFB66:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	leaq	38332+model(%rip), %rsi
	call	request_build
	movl	%ebx, %edi
	call	temp_now@PLT
	movl	%eax, %edx
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	movl	%edx, 58728(%rax,%rbx)
	movl	$0, %eax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE66:
	.size	gd_model_image, .-gd_model_image
	.globl	gd_model_staged_coef
	.type	gd_model_staged_coef, @function
gd_model_staged_coef:
.LFB67:
	.cfi_startproc
	leaq	model(%rip), %rax
	movslq	%edi, %rdi
	movl	38332(%rax,%rdi,8), %ecx
	movl	%ecx, (%rsi)
	movl	38336(%rax,%rdi,8), %eax
	movl	%eax, (%rdx)
	ret
	.cfi_endproc
.LFE67:
	.size	gd_model_staged_coef, .-gd_model_staged_coef
	.globl	gd_model_set_judged
	.type	gd_model_set_judged, @function
gd_model_set_judged:
.LFB68:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	addq	%rdi, %rax
	movl	$1, 32804(%rax)
	movl	$1, 32824(%rax)
	movl	$0, 32828(%rax)
	ret
	.cfi_endproc
.LFE68:
	.size	gd_model_set_judged, .-gd_model_set_judged
	.globl	gd_model_guard_rollback
	.type	gd_model_guard_rollback, @function
gd_model_guard_rollback:
.LFB69:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32844(%rdx,%rax), %esi
	call	request_rollback
	testl	%eax, %eax
	je	.L487
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rdx
	movl	$0, 32828(%rdx,%rbx)
.L487:
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE69:
	.size	gd_model_guard_rollback, .-gd_model_guard_rollback
	.globl	gd_model_renewed
	.type	gd_model_renewed, @function
gd_model_renewed:
.LFB70:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	$1, 60348(%rax,%rdi)
	ret
	.cfi_endproc
.LFE70:
	.size	gd_model_renewed, .-gd_model_renewed
	.globl	gd_model_faulted
	.type	gd_model_faulted, @function
gd_model_faulted:
.LFB71:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	$1, 60352(%rax,%rdi)
	ret
	.cfi_endproc
.LFE71:
	.size	gd_model_faulted, .-gd_model_faulted
	.globl	gd_model_guard_checks
	.type	gd_model_guard_checks, @function
gd_model_guard_checks:
.LFB72:
	.cfi_startproc
	movl	%edi, 35712+model(%rip)
	ret
	.cfi_endproc
.LFE72:
	.size	gd_model_guard_checks, .-gd_model_guard_checks
	.globl	gd_model_guard_count
	.type	gd_model_guard_count, @function
gd_model_guard_count:
.LFB73:
	.cfi_startproc
	cmpl	$1, %esi
	je	.L494
	cmpl	$2, %esi
	je	.L495
	movl	$0, %eax
	testl	%esi, %esi
	je	.L498
.L493:
	ret
.L498:
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	60336(%rax,%rdi), %eax
	ret
.L494:
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	60340(%rax,%rdi), %eax
	ret
.L495:
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	60344(%rax,%rdi), %eax
	jmp	.L493
	.cfi_endproc
.LFE73:
	.size	gd_model_guard_count, .-gd_model_guard_count
	.globl	gd_model_muted
	.type	gd_model_muted, @function
gd_model_muted:
.LFB74:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	60280(%rax,%rdi), %eax
	ret
	.cfi_endproc
.LFE74:
	.size	gd_model_muted, .-gd_model_muted
	.globl	gd_model_defer_rollback
	.type	gd_model_defer_rollback, @function
gd_model_defer_rollback:
.LFB75:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	addq	%rdi, %rax
	movl	%esi, 60356(%rax)
	movl	$0, 60360(%rax)
	movl	$0, 60364(%rax)
	ret
	.cfi_endproc
.LFE75:
	.size	gd_model_defer_rollback, .-gd_model_defer_rollback
	.globl	gd_model_rollback_deferred
	.type	gd_model_rollback_deferred, @function
gd_model_rollback_deferred:
.LFB76:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	60360(%rax,%rdi), %eax
	ret
	.cfi_endproc
.LFE76:
	.size	gd_model_rollback_deferred, .-gd_model_rollback_deferred
	.globl	gd_model_resolve_rollback
	.type	gd_model_resolve_rollback, @function
gd_model_resolve_rollback:
.LFB77:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	cmpl	$0, 60360(%rdx,%rax)
	je	.L507
	movl	%edi, %ebx
	cmpl	$1, %esi
	je	.L504
	cmpl	$2, %esi
	je	.L505
	movl	$-1, %ebp
	testl	%esi, %esi
	je	.L511
.L506:
	movslq	%ebx, %rbx
	imulq	$86336, %rbx, %rbx
	leaq	chains(%rip), %rax
	addq	%rbx, %rax
	movl	$0, 60360(%rax)
	movl	$0, 60364(%rax)
.L502:
	movl	%ebp, %eax
	addq	$8, %rsp
	.cfi_remember_state
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
.L511:
	.cfi_restore_state
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	cmpl	$0, 60364(%rdx,%rax)
	je	.L506
	movq	%rax, %rbp
	leaq	60368(%rdx), %rsi
	addq	%rax, %rsi
	leaq	32768(%rdx), %rax
	leaq	12(%rax,%rbp), %rdi
	movl	$25964, %edx
	call	memcpy@PLT
	leaq	chains(%rip), %rax
	movl	32844(%rax,%rbp), %esi
	movl	%ebx, %edi
	call	request_rollback
	cmpl	$1, %eax
	sbbl	%ebp, %ebp
	movl	$0, %esi
	movl	%ebx, %edi
	call	bank_boundary
	jmp	.L506
.L504:
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	$1, 32820(%rdx,%rax)
	movl	$0, %ebp
	jmp	.L506
.L505:
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rdx
	movl	32844(%rdx,%rax), %esi
	call	request_rollback
	cmpl	$1, %eax
	sbbl	%ebp, %ebp
	jmp	.L506
.L507:
	movl	$-1, %ebp
	jmp	.L502
	.cfi_endproc
.LFE77:
	.size	gd_model_resolve_rollback, .-gd_model_resolve_rollback
	.globl	gd_model_obs_running
	.type	gd_model_obs_running, @function
gd_model_obs_running:
.LFB78:
	.cfi_startproc
	movl	%edi, 35768+model(%rip)
	ret
	.cfi_endproc
.LFE78:
	.size	gd_model_obs_running, .-gd_model_obs_running
	.globl	gd_model_ch_status
	.type	gd_model_ch_status, @function
gd_model_ch_status:
.LFB79:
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
	movq	%rsi, %rcx
	movslq	%edi, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %rax
	addq	%rdx, %rax
	movl	60280(%rax), %ebx
	leal	(%rbx,%rbx), %edx
	movl	60352(%rax), %eax
	sall	$2, %eax
	orl	%eax, %edx
	movq	35696+model(%rip), %rax
	addq	$15, %rax
	cmpq	8+model(%rip), %rax
	setl	%al
	movzbl	%al, %eax
	addl	%eax, %eax
	movl	35768+model(%rip), %r8d
	testl	%r8d, %r8d
	jne	.L514
	movslq	%edi, %r9
	imulq	$86336, %r9, %r9
	leaq	chains(%rip), %rsi
	addq	%r9, %rsi
	movl	32828(%rsi), %ebx
	leal	0(,%rbx,8), %r9d
	movl	%eax, %r10d
	orl	$4, %r10d
	cmpl	$0, 32840(%rsi)
	jne	.L516
	orl	$12, %eax
	movl	%eax, %r10d
.L516:
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	leaq	chains(%rip), %rsi
	movl	32812(%rsi,%rax), %eax
	sall	$5, %eax
	orl	%r9d, %eax
	orl	%eax, %edx
	movl	%r10d, %eax
	orl	$48, %eax
.L523:
	movslq	%edi, %rsi
	imulq	$86336, %rsi, %rsi
	leaq	chains(%rip), %r9
	movl	32808(%r9,%rsi), %r9d
	cmpl	$1, %r9d
	je	.L517
	movslq	%edi, %rsi
	imulq	$86336, %rsi, %rsi
	leaq	chains(%rip), %r10
	addq	%rsi, %r10
	movl	32792(%r10), %esi
	sall	$8, %esi
	movl	%r9d, %r11d
	sall	$6, %r11d
	orl	%r11d, %esi
	movl	32800(%r10), %r10d
	sall	$10, %r10d
	orl	%r10d, %esi
	orl	%edx, %esi
	movl	%eax, %edx
	orl	$1472, %edx
	orl	$1984, %eax
	testl	%r9d, %r9d
	cmovne	%edx, %eax
.L519:
	movslq	%edi, %rdx
	imulq	$86336, %rdx, %rdx
	leaq	chains(%rip), %r9
	movl	32804(%r9,%rdx), %r9d
	sall	$11, %r9d
	movl	%eax, %edx
	orb	$8, %dh
	testl	%r8d, %r8d
	cmove	%edx, %eax
	movslq	%edi, %r10
	imulq	$86336, %r10, %r10
	leaq	chains(%rip), %rdx
	addq	%r10, %rdx
	movl	32780(%rdx), %r12d
	sall	$12, %r12d
	orl	%r9d, %r12d
	movl	32784(%rdx), %ebp
	sall	$14, %ebp
	movl	32788(%rdx), %ebx
	sall	$16, %ebx
	movl	32816(%rdx), %r11d
	sall	$18, %r11d
	movl	32820(%rdx), %r10d
	sall	$19, %r10d
	movl	60348(%rdx), %r9d
	sall	$23, %r9d
	movl	%eax, %r13d
	orl	$1044480, %r13d
	orl	$9433088, %eax
	testl	%r8d, %r8d
	movl	%r13d, %edx
	cmove	%eax, %edx
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	32844(%rax,%rdi), %eax
	sall	$24, %eax
	orl	%r12d, %eax
	orl	%ebp, %eax
	orl	%ebx, %eax
	orl	%r11d, %eax
	orl	%r10d, %eax
	orl	%r9d, %eax
	orl	%esi, %eax
	orl	$-16777216, %edx
	movl	%edx, (%rcx)
	popq	%rbx
	.cfi_remember_state
	.cfi_def_cfa_offset 32
	popq	%rbp
	.cfi_def_cfa_offset 24
	popq	%r12
	.cfi_def_cfa_offset 16
	popq	%r13
	.cfi_def_cfa_offset 8
	ret
.L517:
	.cfi_restore_state
	movslq	%edi, %rsi
	imulq	$86336, %rsi, %rsi
	leaq	chains(%rip), %r9
	addq	%rsi, %r9
	movl	32792(%r9), %esi
	sall	$8, %esi
	movl	32800(%r9), %r9d
	sall	$10, %r9d
	orl	%r9d, %esi
	orl	%edx, %esi
	orb	$5, %ah
	jmp	.L519
.L514:
	movslq	%edi, %rsi
	imulq	$86336, %rsi, %rsi
	leaq	chains(%rip), %r9
	addq	%rsi, %r9
	movl	32812(%r9), %esi
	sall	$5, %esi
	movl	32828(%r9), %r9d
	sall	$3, %r9d
	orl	%r9d, %esi
	orl	%esi, %edx
	orl	$32, %eax
	jmp	.L523
	.cfi_endproc
.LFE79:
	.size	gd_model_ch_status, .-gd_model_ch_status
	.globl	gd_model_counter
	.type	gd_model_counter, @function
gd_model_counter:
.LFB80:
	.cfi_startproc
	cmpl	$2, %esi
	je	.L527
	jg	.L528
	testl	%esi, %esi
	je	.L529
	cmpl	$1, %esi
	jne	.L533
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	32772(%rax,%rdi), %eax
	ret
.L533:
	movl	$0, %eax
	ret
.L528:
	cmpl	$3, %esi
	jne	.L534
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rdx
	addq	%rdi, %rdx
	movl	58740(%rdx), %eax
	sall	$16, %eax
	orl	58736(%rdx), %eax
	ret
.L534:
	movl	$0, %eax
	ret
.L529:
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	32768(%rax,%rdi), %eax
	ret
.L527:
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	32776(%rax,%rdi), %eax
	ret
	.cfi_endproc
.LFE80:
	.size	gd_model_counter, .-gd_model_counter
	.globl	gd_model_pending
	.type	gd_model_pending, @function
gd_model_pending:
.LFB81:
	.cfi_startproc
	cmpl	$0, 35644+model(%rip)
	setne	%al
	movzbl	%al, %eax
	ret
	.cfi_endproc
.LFE81:
	.size	gd_model_pending, .-gd_model_pending
	.globl	gd_model_active_gen
	.type	gd_model_active_gen, @function
gd_model_active_gen:
.LFB82:
	.cfi_startproc
	movl	35668+model(%rip), %eax
	ret
	.cfi_endproc
.LFE82:
	.size	gd_model_active_gen, .-gd_model_active_gen
	.globl	gd_model_lut_word
	.type	gd_model_lut_word, @function
gd_model_lut_word:
.LFB83:
	.cfi_startproc
	leaq	chains(%rip), %r9
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$21584, %rdi, %rax
	leaq	8192(%rsi,%rax), %rax
	movslq	12(%r9,%rax,4), %rax
	salq	$4, %rax
	movslq	%edx, %rdx
	addq	%rdx, %rax
	salq	$6, %rax
	imulq	$10792, %rdi, %rdi
	movslq	%ecx, %rcx
	leaq	4226(%rdi,%rcx), %rdx
	addq	%rdx, %rax
	leaq	(%r9,%rax,8), %rdx
	testl	%r8d, %r8d
	je	.L540
	movzwl	6(%rdx), %eax
	sall	$16, %eax
	movzwl	4(%rdx), %edx
	orl	%edx, %eax
	ret
.L540:
	movzwl	2(%rdx), %eax
	sall	$16, %eax
	movzwl	(%rdx), %edx
	orl	%edx, %eax
	ret
	.cfi_endproc
.LFE83:
	.size	gd_model_lut_word, .-gd_model_lut_word
	.globl	gd_model_rsqrt
	.type	gd_model_rsqrt, @function
gd_model_rsqrt:
.LFB84:
	.cfi_startproc
	pushq	%rbx
	.cfi_def_cfa_offset 16
	.cfi_offset 3, -16
	movl	%edi, %ebx
	call	build_tables
	andl	$127, %ebx
	leaq	rsqrt_table(%rip), %rax
	movl	(%rax,%rbx,4), %eax
	popq	%rbx
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE84:
	.size	gd_model_rsqrt, .-gd_model_rsqrt
	.globl	gd_model_power
	.type	gd_model_power, @function
gd_model_power:
.LFB85:
	.cfi_startproc
	pushq	%rbp
	.cfi_def_cfa_offset 16
	.cfi_offset 6, -16
	pushq	%rbx
	.cfi_def_cfa_offset 24
	.cfi_offset 3, -24
	subq	$8, %rsp
	.cfi_def_cfa_offset 32
	movl	%edi, %ebx
	movl	%esi, %ebp
	call	build_tables
	movslq	%ebp, %rbp
	movslq	%ebx, %rdi
	movq	%rdi, %rax
	salq	$6, %rax
	addq	%rdi, %rax
	addq	%rbp, %rax
	leaq	power_table(%rip), %rdx
	movl	(%rdx,%rax,4), %eax
	addq	$8, %rsp
	.cfi_def_cfa_offset 24
	popq	%rbx
	.cfi_def_cfa_offset 16
	popq	%rbp
	.cfi_def_cfa_offset 8
	ret
	.cfi_endproc
.LFE85:
	.size	gd_model_power, .-gd_model_power
	.globl	gd_model_set_temp
	.type	gd_model_set_temp, @function
gd_model_set_temp:
.LFB86:
	.cfi_startproc
	leaq	chains(%rip), %rax
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$21584, %rdi, %rdi
	leaq	8192(%rsi,%rdi), %rdx
	movslq	12(%rax,%rdx,4), %rdx
	leaq	14672(%rdi,%rdx), %rdx
	movl	16(%rax,%rdx,4), %eax
	ret
	.cfi_endproc
.LFE86:
	.size	gd_model_set_temp, .-gd_model_set_temp
	.globl	gd_model_set_coef
	.type	gd_model_set_coef, @function
gd_model_set_coef:
.LFB87:
	.cfi_startproc
	leaq	chains(%rip), %rax
	andl	$1, %ecx
	movslq	%esi, %rsi
	movslq	%edi, %rdi
	imulq	$21584, %rdi, %rdi
	leaq	8192(%rsi,%rdi), %rsi
	movslq	12(%rax,%rsi,4), %rsi
	movslq	%edx, %rdx
	leaq	(%rsi,%rsi,4), %rsi
	leaq	(%rdx,%rsi,8), %rdx
	leaq	(%rdi,%rdx,2), %rdx
	leaq	8208(%rcx,%rdx), %rdx
	movl	16(%rax,%rdx,4), %eax
	ret
	.cfi_endproc
.LFE87:
	.size	gd_model_set_coef, .-gd_model_set_coef
	.globl	gd_model_settle_set_temp
	.type	gd_model_settle_set_temp, @function
gd_model_settle_set_temp:
.LFB88:
	.cfi_startproc
	leaq	chains(%rip), %rax
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdx
	movslq	32780(%rax,%rdx), %rdx
	imulq	$21584, %rdi, %rdi
	leaq	14672(%rdx,%rdi), %rdx
	movl	%esi, 16(%rax,%rdx,4)
	ret
	.cfi_endproc
.LFE88:
	.size	gd_model_settle_set_temp, .-gd_model_settle_set_temp
	.globl	core_time
	.type	core_time, @function
core_time:
.LFB89:
	.cfi_startproc
	movq	8+model(%rip), %rax
	ret
	.cfi_endproc
.LFE89:
	.size	core_time, .-core_time
	.globl	core_chains
	.type	core_chains, @function
core_chains:
.LFB90:
	.cfi_startproc
	movl	model(%rip), %eax
	ret
	.cfi_endproc
.LFE90:
	.size	core_chains, .-core_chains
	.globl	core_active_ctrl
	.type	core_active_ctrl, @function
core_active_ctrl:
.LFB91:
	.cfi_startproc
	movslq	%edi, %rdi
	movl	26928+model(%rip), %eax
	subl	$1, %eax
	cltq
	imulq	$204, %rax, %rax
	leaq	272(%rdi,%rax), %rdx
	leaq	model(%rip), %rax
	movl	20(%rax,%rdx,4), %eax
	ret
	.cfi_endproc
.LFE91:
	.size	core_active_ctrl, .-core_active_ctrl
	.globl	core_active_grid
	.type	core_active_grid, @function
core_active_grid:
.LFB92:
	.cfi_startproc
	movl	26928+model(%rip), %eax
	subl	$1, %eax
	cltq
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	movl	1620(%rdx,%rax), %eax
	ret
	.cfi_endproc
.LFE92:
	.size	core_active_grid, .-core_active_grid
	.globl	core_active_hyst
	.type	core_active_hyst, @function
core_active_hyst:
.LFB93:
	.cfi_startproc
	movl	26928+model(%rip), %eax
	subl	$1, %eax
	cltq
	imulq	$816, %rax, %rax
	leaq	model(%rip), %rdx
	movl	1624(%rdx,%rax), %eax
	ret
	.cfi_endproc
.LFE93:
	.size	core_active_hyst, .-core_active_hyst
	.globl	core_coef_bound
	.type	core_coef_bound, @function
core_coef_bound:
.LFB94:
	.cfi_startproc
	movl	35736+model(%rip), %eax
	ret
	.cfi_endproc
.LFE94:
	.size	core_coef_bound, .-core_coef_bound
	.globl	core_active_valid
	.type	core_active_valid, @function
core_active_valid:
.LFB95:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	32792(%rax,%rdi), %eax
	ret
	.cfi_endproc
.LFE95:
	.size	core_active_valid, .-core_active_valid
	.globl	core_active_judged
	.type	core_active_judged, @function
core_active_judged:
.LFB96:
	.cfi_startproc
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	leaq	chains(%rip), %rax
	movl	32804(%rax,%rdi), %eax
	ret
	.cfi_endproc
.LFE96:
	.size	core_active_judged, .-core_active_judged
	.globl	core_active_temp
	.type	core_active_temp, @function
core_active_temp:
.LFB97:
	.cfi_startproc
	leaq	chains(%rip), %rax
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdx
	movslq	32780(%rax,%rdx), %rdx
	imulq	$21584, %rdi, %rdi
	leaq	14672(%rdx,%rdi), %rdx
	movl	16(%rax,%rdx,4), %eax
	ret
	.cfi_endproc
.LFE97:
	.size	core_active_temp, .-core_active_temp
	.globl	core_active_coef
	.type	core_active_coef, @function
core_active_coef:
.LFB98:
	.cfi_startproc
	movq	%rsi, %rcx
	leaq	chains(%rip), %rdx
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdi
	movslq	32780(%rdx,%rdi), %rax
	leaq	(%rax,%rax,4), %rax
	salq	$6, %rax
	leaq	32848(%rdi,%rax), %rsi
	addq	%rdx, %rsi
	movq	(%rsi), %rax
	movq	%rax, (%rcx)
	movq	312(%rsi), %rax
	movq	%rax, 312(%rcx)
	leaq	8(%rcx), %rdi
	andq	$-8, %rdi
	subq	%rdi, %rcx
	subq	%rcx, %rsi
	addl	$320, %ecx
	shrl	$3, %ecx
	movl	%ecx, %ecx
	rep movsq
	ret
	.cfi_endproc
.LFE98:
	.size	core_active_coef, .-core_active_coef
	.globl	core_blocked
	.type	core_blocked, @function
core_blocked:
.LFB99:
	.cfi_startproc
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	movl	$1, %edx
	leaq	chains(%rip), %rcx
	cmpl	$0, 60280(%rcx,%rax)
	jne	.L558
	cmpl	$0, 60352(%rcx,%rax)
	setne	%dl
	movzbl	%dl, %edx
.L558:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE99:
	.size	core_blocked, .-core_blocked
	.globl	core_shadow_busy
	.type	core_shadow_busy, @function
core_shadow_busy:
.LFB100:
	.cfi_startproc
	movslq	%edi, %rax
	imulq	$86336, %rax, %rax
	movl	$1, %edx
	leaq	chains(%rip), %rcx
	cmpl	$0, 32808(%rcx,%rax)
	jne	.L561
	cmpl	$0, 32812(%rcx,%rax)
	setne	%dl
	movzbl	%dl, %edx
.L561:
	movl	%edx, %eax
	ret
	.cfi_endproc
.LFE100:
	.size	core_shadow_busy, .-core_shadow_busy
	.globl	core_step_build
	.type	core_step_build, @function
core_step_build:
.LFB101:
	.cfi_startproc
	movl	%edx, %r9d
	movslq	%edi, %rdi
	imulq	$86336, %rdi, %rdx
	leaq	chains(%rip), %rax
	leaq	58384(%rax,%rdx), %r8
	movl	$40, %ecx
	movq	%r8, %rdi
	rep movsq
	addq	%rdx, %rax
	movl	$1, 32808(%rax)
	movl	$0, 32796(%rax)
	movl	$0, 32832(%rax)
	movl	%r9d, 58728(%rax)
	movl	$1, 58732(%rax)
	ret
	.cfi_endproc
.LFE101:
	.size	core_step_build, .-core_step_build
	.section	.rodata
	.align 32
	.type	column_order, @object
	.size	column_order, 160
column_order:
	.long	1
	.long	2
	.long	3
	.long	4
	.long	5
	.long	6
	.long	7
	.long	1
	.long	2
	.long	3
	.long	4
	.long	5
	.long	1
	.long	2
	.long	3
	.long	4
	.long	5
	.long	1
	.long	2
	.long	3
	.long	4
	.long	5
	.long	3
	.long	5
	.long	3
	.long	5
	.long	3
	.long	5
	.long	3
	.long	5
	.long	3
	.long	3
	.long	3
	.long	3
	.long	1
	.long	3
	.long	1
	.long	1
	.long	3
	.long	1
	.align 32
	.type	column_branch, @object
	.size	column_branch, 160
column_branch:
	.long	0
	.long	0
	.long	0
	.long	0
	.long	0
	.long	0
	.long	0
	.long	3
	.long	3
	.long	3
	.long	3
	.long	3
	.long	6
	.long	6
	.long	6
	.long	6
	.long	6
	.long	9
	.long	9
	.long	9
	.long	9
	.long	9
	.long	1
	.long	1
	.long	4
	.long	4
	.long	7
	.long	7
	.long	10
	.long	10
	.long	2
	.long	5
	.long	8
	.long	11
	.long	12
	.long	12
	.long	13
	.long	14
	.long	14
	.long	15
	.local	tables_ready
	.comm	tables_ready,4,4
	.local	power_delta
	.comm	power_delta,2048,32
	.local	power_table
	.comm	power_table,2080,32
	.local	rsqrt_table
	.comm	rsqrt_table,512,32
	.local	chains
	.comm	chains,5525504,32
	.local	model
	.comm	model,38912,32
	.section	.rodata.cst4,"aM",@progbits,4
	.align 4
.LC0:
	.long	1207959552
	.section	.rodata.cst8,"aM",@progbits,8
	.align 8
.LC1:
	.long	0
	.long	1072693248
	.align 8
.LC3:
	.long	0
	.long	1093664768
	.align 8
.LC4:
	.long	0
	.long	1071644672
	.align 8
.LC5:
	.long	0
	.long	1127219200
	.section	.rodata.cst4
	.align 4
.LC7:
	.long	1056964608
	.align 4
.LC8:
	.long	1015021568
	.section	.rodata.cst8
	.align 8
.LC9:
	.long	-1
	.long	2147483647
	.ident	"GCC: (Debian 12.4.0-5) 12.4.0"
	.section	.note.GNU-stack,"",@progbits
