  // UPDATE PROTOCOL TESTS
  string update_test_names[$];
