// Parity tests

// Build a parity test by name, or return null
function automatic tb_test make_parity_test(tb_env env, string name);
  return null;
endfunction
