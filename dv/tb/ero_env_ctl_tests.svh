function automatic ero_test create_ctl_test(string name, ero_env env);
  return null;
endfunction
