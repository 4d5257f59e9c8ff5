function automatic ero_test create_fence_test(string name, ero_env env);
  return null;
endfunction
