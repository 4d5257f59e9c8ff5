function automatic ero_test create_target_test(string name, ero_env env);
  return null;
endfunction
