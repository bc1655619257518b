# Shared building blocks
LINT_TOPS += rga_fifo:rtl/common/common_lint.f
ELAB_TOPS += rga_fifo:rtl/common/common.f
