// Top-level tests of the soft output stream

function automatic tb_top_test tb_top_select_soft_test(tb_top_env env, string name);
  return null;
endfunction
