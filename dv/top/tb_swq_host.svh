  localparam int PAIRS_PER_BATCH = 16;

  // software's view of the queue: the word stream and the records cut from it
  class swq_record;
    logic [31:0] meta[SWQ_META_WORDS];
    fz_bytes_t data;
  endclass

  logic [31:0] stream_words[$];
  swq_record records[$];

  // reads SWQ_STATUS and SWQ_DATA in pairs until a whole batch finds the queue empty
  task automatic service_queue();
    bit more = 1;
    while (more) begin
      int first = env.host.done.size();
      more = 0;
      for (int k = 0; k < PAIRS_PER_BATCH; k++) begin
        env.host.read(REG_SWQ_STATUS, 5000);
        env.host.read(REG_SWQ_DATA, 5001);
      end
      run_until_idle(20_000);
      for (int k = 0; k < PAIRS_PER_BATCH; k++) begin
        fz_axil_done_t status = env.host.done[first+2*k];
        fz_axil_done_t data = env.host.done[first+2*k+1];
        if (status.rdata[0]) begin
          stream_words.push_back(data.rdata);
          more = 1;
        end
      end
    end
    while (stream_words.size() >= SWQ_META_WORDS) begin
      int length = stream_words[0][11:0];
      int frame_words = (length + 3) / 4;
      swq_record record;
      if (stream_words.size() < SWQ_META_WORDS + frame_words) break;
      record = new();
      foreach (record.meta[i]) record.meta[i] = stream_words.pop_front();
      for (int k = 0; k < frame_words; k++) begin
        logic [31:0] word = stream_words.pop_front();
        for (int b = 0; b < 4; b++) if (4 * k + b < length) record.data.push_back(word[8*b+:8]);
      end
      records.push_back(record);
    end
  endtask

  // the first record not yet taken that holds the frame, from the given port unless it is negative
  function automatic int find_record(const ref fz_bytes_t data, ref bit taken[int],
                                     input int port = -1);
    foreach (records[i])
    if (!taken.exists(i) && records[i].data == data &&
        (port < 0 || records[i].meta[0][18:16] == 3'(port))) begin
      taken[i] = 1;
      return i;
    end
    return -1;
  endfunction
