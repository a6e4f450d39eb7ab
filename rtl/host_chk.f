// Host bound checkers and bind files, after rtl/chk.f
