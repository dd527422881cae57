# The lanes are cut after elaboration and laid out on their own (htd_siso.mk). A lane keeps its
# window buffer and alpha stack, which are register-file macros in this build.
HTD_CUT_MODULES = htd_siso
