+define+COR_TB_TREE_OFF
-f dv/tests/regs/files.f
