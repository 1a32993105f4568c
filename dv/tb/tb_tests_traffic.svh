  // TRAFFIC AND FAIRNESS TESTS
  string traffic_test_names[$];
