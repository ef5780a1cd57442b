class requester;
  int                   rid;
  int                   max_outstanding = 4;
  int                   remaining;
  int                   outstanding;
  bit             [6:0] tag_count;
  traffic_profile       profile;
endclass
