# Context load of form E, rejected

ctx_load_e:
  fail CTX_PARAM
