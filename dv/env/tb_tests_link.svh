// Link management tests

// Build a link management test by name, or return null
function automatic tb_test make_link_test(tb_env env, string name);
  return null;
endfunction
