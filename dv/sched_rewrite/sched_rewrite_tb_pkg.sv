package sched_rewrite_tb_pkg;

  import cpn_prng_pkg::prng;

  localparam logic [31:0] SyncCode = 32'hF4C3_5A96;
  localparam logic [31:0] CrcStart = 32'hFFFF_FFFF;

  // error codes of the interface specification
  localparam int CodeNone = 0;
  localparam int CodeFlash = 1;
  localparam int CodeSlave = 2;
  localparam int CodeDecode = 3;
  localparam int CodeFormat = 4;
  localparam int CodeAbort = 11;

  localparam int unsigned TileLimit = 24;

  // header check code: crc-8, polynomial 0x07, zero start, over bits 31:8 msb first
  function automatic logic [7:0] check_code(input logic [31:0] header);
    logic [7:0] code;
    logic       feedback;
    code = 8'h00;
    for (int i = 31; i >= 8; i--) begin
      feedback = code[7] ^ header[i];
      code = {code[6:0], 1'b0};
      if (feedback) code = code ^ 8'h07;
    end
    return code;
  endfunction

  function automatic logic [31:0] with_check(input logic [31:0] header);
    return {header[31:8], check_code(header)};
  endfunction

  // crc-32 register step over one word, msb first, no reflection
  function automatic logic [31:0] crc_add(input logic [31:0] state, input logic [31:0] word);
    logic [31:0] next;
    logic        feedback;
    next = state;
    for (int i = 31; i >= 0; i--) begin
      feedback = next[31] ^ word[i];
      next = next << 1;
      if (feedback) next = next ^ 32'h04C1_1DB7;
    end
    return next;
  endfunction

  function automatic logic [31:0] crc_of(input logic [31:0] words[$]);
    logic [31:0] state;
    state = CrcStart;
    foreach (words[i]) state = crc_add(state, words[i]);
    return ~state;
  endfunction

  function automatic string error_name(input int code);
    case (code)
      CodeNone:   return "none";
      CodeFlash:  return "FLASH_DATA";
      CodeSlave:  return "AXI_SLVERR";
      CodeDecode: return "AXI_DECERR";
      CodeFormat: return "FORMAT";
      CodeAbort:  return "ABORT";
      default:   return $sformatf("code %0d", code);
    endcase
  endfunction

  // the rewriting rules, from the stream rewriting section
  class rw_model;
    typedef enum {
      AtHeader,
      AtGlobal,
      AtRecord,
      AtConfigCrc,
      AtPayload,
      AtFrameCrc
    } place_e;

    int unsigned tile;
    logic [15:0] run;
    bit [2:0] next_epoch;
    bit [2:0] last_epoch;
    bit       allocated;
    bit [2:0] skip[$];
    bit [3:0] map_stored[$];
    bit [2:0] map_given[$];

    // result of the last operation
    logic [31:0] words[$];
    int unsigned sync_count;
    int unsigned config_count;
    int unsigned data_count;
    int error;
    logic [31:0] error_addr;
    int unsigned filler_words;
    place_e error_place;

    // packet position while an image is walked
    place_e place;
    int unsigned records_left;
    int unsigned payload_left;
    int unsigned frames_left;
    int unsigned frame_words;
    logic [31:0] config_crc;
    logic [31:0] frame_crc;

    function void run_start(input int unsigned run_tile, input logic [15:0] run_number,
                           input logic [31:0] epoch_reg);
      tile = run_tile;
      run = run_number;
      next_epoch = (allocated ? last_epoch : epoch_reg[2:0]) + 3'd1;
      skip.delete();
      if (epoch_reg[4] && !epoch_reg[3]) skip.push_back(epoch_reg[2:0]);
      if (epoch_reg[12] && !epoch_reg[11]) skip.push_back(epoch_reg[10:8]);
      map_stored.delete();
      map_given.delete();
    endfunction

    function bit skipped(input bit [2:0] epoch);
      foreach (skip[i]) if (skip[i] == epoch) return 1'b1;
      return 1'b0;
    endfunction

    function bit [2:0] allocate();
      bit [2:0] epoch;
      epoch = next_epoch;
      while (skipped(epoch)) epoch = epoch + 3'd1;
      next_epoch = epoch + 3'd1;
      last_epoch = epoch;
      allocated = 1'b1;
      return epoch;
    endfunction

    // a reset of the rewriter forgets every epoch it allocated
    function void reset();
      allocated = 1'b0;
      last_epoch = '0;
    endfunction

    function void clear_result();
      words.delete();
      sync_count = 0;
      config_count = 0;
      data_count = 0;
      error = CodeNone;
      error_addr = '0;
      filler_words = 0;
      place = AtHeader;
    endfunction

    function void reset_sequence();
      bit [2:0]    epoch;
      logic [31:0] config_header;
      clear_result();
      epoch = allocate();
      config_header = with_check({3'd1, 1'b0, epoch, 5'd0, 12'd0, 8'd0});
      words.push_back(SyncCode);
      words.push_back(config_header);
      words.push_back({run, 16'h0000});
      words.push_back(~crc_add(crc_add(CrcStart, config_header), {run, 16'h0000}));
      words.push_back(with_check({3'd2, 1'b0, epoch, 9'd0, 8'd0, 8'd0}));
      sync_count = 1;
      config_count = 1;
      data_count = 1;
    endfunction

    function void send_frame_start();
      place = AtPayload;
      payload_left = frame_words;
      frame_crc = CrcStart;
    endfunction

    // the rest of an open packet: zero words and the crc register left uninverted
    function void fill();
      while (place != AtHeader) begin
        case (place)
          AtGlobal: begin
            words.push_back(32'h0);
            config_crc = crc_add(config_crc, 32'h0);
            place = (records_left != 0) ? AtRecord : AtConfigCrc;
          end
          AtRecord: begin
            words.push_back(32'h0);
            config_crc = crc_add(config_crc, 32'h0);
            records_left--;
            if (records_left == 0) place = AtConfigCrc;
          end
          AtConfigCrc: begin
            words.push_back(config_crc);
            place = AtHeader;
          end
          AtPayload: begin
            words.push_back(32'h0);
            frame_crc = crc_add(frame_crc, 32'h0);
            payload_left--;
            if (payload_left == 0) place = AtFrameCrc;
          end
          AtFrameCrc: begin
            words.push_back(frame_crc);
            frames_left--;
            if (frames_left == 0) place = AtHeader;
            else send_frame_start();
          end
          default: place = AtHeader;
        endcase
        filler_words++;
      end
    endfunction

    // taken: words the rewriter took before an abort, or the whole length
    function void stream(input logic [31:0] image[$], input logic [1:0] resp[$],
                         input logic [31:0] base, input bit retarget, input int unsigned length,
                         input int unsigned taken);
      logic [31:0] word;
      logic [31:0] addr;
      logic [31:0] rewritten;
      logic [31:0] stored_crc;
      bit          stop;
      bit          found;
      bit [2:0]    given;
      clear_result();
      stop = 1'b0;
      for (int unsigned i = 0; i < taken && !stop; i++) begin
        error_place = place;
        word = image[i];
        addr = base + 32'(4 * i);
        if (resp[i] == 2'd2 || resp[i] == 2'd3) begin
          error = (resp[i] == 2'd2) ? CodeSlave : CodeDecode;
          error_addr = addr;
          fill();
          stop = 1'b1;
          continue;
        end
        case (place)
          AtHeader: begin
            if (word == SyncCode) begin
              words.push_back(word);
              sync_count++;
            end else if (check_code(word) != word[7:0]) begin
              error = CodeFlash;
              error_addr = addr;
              stop = 1'b1;
            end else if (word[31:29] == 3'd1) begin
              if (word[28] || word[24:20] > 5'd1) begin
                error = CodeFormat;
                error_addr = addr;
                stop = 1'b1;
              end else begin
                given = allocate();
                map_stored.push_front(word[28:25]);
                map_given.push_front(given);
                if (map_stored.size() > 2) begin
                  void'(map_stored.pop_back());
                  void'(map_given.pop_back());
                end
                rewritten = with_check({word[31:29], 1'b0, given, word[24:0]});
                words.push_back(rewritten);
                config_count++;
                stored_crc = crc_add(CrcStart, word);
                config_crc = crc_add(CrcStart, rewritten);
                records_left = int'(word[24:20]);
                place = AtGlobal;
              end
            end else if (word[31:29] == 3'd2) begin
              found = 1'b0;
              foreach (map_stored[m]) begin
                if (!found && map_stored[m] == word[28:25]) begin
                  found = 1'b1;
                  given = map_given[m];
                end
              end
              if (!found) begin
                error = CodeFormat;
                error_addr = addr;
                stop = 1'b1;
              end else begin
                words.push_back(with_check({word[31:29], 1'b0, given, word[24:0]}));
                data_count++;
                frame_words = int'(word[24:16]) + 1;
                frames_left = int'(word[15:8]);
                if (frames_left != 0) send_frame_start();
              end
            end else begin
              error = CodeFormat;
              error_addr = addr;
              stop = 1'b1;
            end
          end
          AtGlobal: begin
            if (word[31:16] != 16'h0000) begin
              error = CodeFormat;
              error_addr = addr;
              fill();
              stop = 1'b1;
            end else begin
              words.push_back(word);
              stored_crc = crc_add(stored_crc, word);
              config_crc = crc_add(config_crc, word);
              place = (records_left != 0) ? AtRecord : AtConfigCrc;
            end
          end
          AtRecord: begin
            if (!retarget && word[31:27] != tile[4:0]) begin
              error = CodeFormat;
              error_addr = addr;
              fill();
              stop = 1'b1;
            end else begin
              rewritten = {tile[4:0], word[26:0]};
              words.push_back(rewritten);
              stored_crc = crc_add(stored_crc, word);
              config_crc = crc_add(config_crc, rewritten);
              records_left--;
              if (records_left == 0) place = AtConfigCrc;
            end
          end
          AtConfigCrc: begin
            place = AtHeader;
            if (word == ~stored_crc) begin
              words.push_back(~config_crc);
            end else begin
              words.push_back(config_crc);
              error = CodeFlash;
              error_addr = addr;
              stop = 1'b1;
            end
          end
          AtPayload: begin
            words.push_back(word);
            frame_crc = crc_add(frame_crc, word);
            payload_left--;
            if (payload_left == 0) place = AtFrameCrc;
          end
          AtFrameCrc: begin
            words.push_back(word);
            stored_crc = ~frame_crc;
            frames_left--;
            if (frames_left == 0) place = AtHeader;
            else send_frame_start();
            if (word != stored_crc) begin
              error = CodeFlash;
              error_addr = addr;
              fill();
              stop = 1'b1;
            end
          end
          default: stop = 1'b1;
        endcase
      end
      if (!stop) error_place = place;
      if (!stop && taken < length) begin
        error = CodeAbort;
        error_addr = '0;
        fill();
      end else if (!stop && place != AtHeader) begin
        error = CodeFormat;
        error_addr = base + 32'(4 * length);
        fill();
      end
    endfunction
  endclass

  // stored images of random packets, with chosen faults
  class image_gen;
    prng rng;
    int unsigned tile;
    bit [3:0] config_epochs[$];

    // fault rates in percent per packet
    int unsigned foreign_percent;
    int unsigned source_percent;
    int unsigned records_percent;
    int unsigned type_percent;
    int unsigned epoch_percent;
    int unsigned reserved_percent;
    int unsigned global_percent;
    int unsigned long_frame_percent;

    function new(input longint unsigned seed);
      rng = new(seed);
    endfunction

    function void new_run(input int unsigned run_tile);
      tile = run_tile;
      config_epochs.delete();
    endfunction

    function logic [31:0] random_word();
      return 32'(rng.next());
    endfunction

    function void add_config(ref logic [31:0] image[$], input bit retarget);
      logic [31:0] packet[$];
      bit [3:0]    epoch;
      int unsigned records;
      logic [11:0] reserved;
      logic [31:0] record;
      logic [31:0] global_word;
      bit [4:0]    node;
      epoch = 4'(rng.below(8));
      if (rng.percent(source_percent)) epoch[3] = 1'b1;
      records = rng.percent(20) ? 0 : 1;
      if (rng.percent(records_percent)) records = rng.range(2, 4);
      reserved = rng.percent(reserved_percent) ? 12'(rng.next()) : 12'h0;
      packet.push_back(with_check({3'd1, epoch, 5'(records), reserved, 8'h00}));
      global_word = random_word();
      global_word[31:16] = 16'h0000;
      if (rng.percent(global_percent)) global_word[31:16] = 16'(rng.range(1, 16'hFFFF));
      packet.push_back(global_word);
      for (int unsigned r = 0; r < records; r++) begin
        node = 5'(tile);
        if (retarget) node = 5'(rng.below(TileLimit));
        if (rng.percent(foreign_percent)) begin
          do node = 5'(rng.below(32)); while (node == 5'(tile));
        end
        record = random_word();
        record[31:27] = node;
        packet.push_back(record);
      end
      packet.push_back(crc_of(packet));
      foreach (packet[i]) image.push_back(packet[i]);
      config_epochs.push_front(epoch);
    endfunction

    function bit [3:0] data_epoch();
      bit [3:0] epoch;
      if (rng.percent(epoch_percent)) begin
        do epoch = 4'(rng.below(16));
        while (epoch == config_epochs[0]
               || (config_epochs.size() > 1 && epoch == config_epochs[1]));
        return epoch;
      end
      if (config_epochs.size() > 1 && rng.percent(30)) return config_epochs[1];
      return config_epochs[0];
    endfunction

    function void add_data(ref logic [31:0] image[$]);
      logic [31:0] frame[$];
      int unsigned length;
      int unsigned frames;
      if (config_epochs.size() == 0) add_config(image, 1'b1);
      length = rng.range(1, 8);
      if (rng.percent(long_frame_percent)) length = rng.range(9, 80);
      if (rng.percent(1)) length = 512;
      frames = rng.percent(10) ? 0 : rng.range(1, 3);
      image.push_back(with_check({3'd2, data_epoch(), 9'(length - 1), 8'(frames), 8'h00}));
      for (int unsigned f = 0; f < frames; f++) begin
        frame.delete();
        for (int unsigned w = 0; w < length; w++) frame.push_back(random_word());
        foreach (frame[i]) image.push_back(frame[i]);
        image.push_back(crc_of(frame));
      end
    endfunction

    function void add_bad_type(ref logic [31:0] image[$]);
      logic [31:0] header;
      bit [2:0]    ptype;
      do ptype = 3'(rng.below(8)); while (ptype == 3'd1 || ptype == 3'd2);
      do header = with_check({ptype, 29'(rng.next())}); while (header == SyncCode);
      image.push_back(header);
    endfunction

    // one image of whole packets; the caller adds bit flips, errors and cuts
    function void build(ref logic [31:0] image[$], input bit retarget, input int unsigned packets);
      image.delete();
      for (int unsigned p = 0; p < packets; p++) begin
        if (rng.percent(type_percent)) add_bad_type(image);
        else if (rng.percent(10)) image.push_back(SyncCode);
        else if (config_epochs.size() == 0 || rng.percent(30)) add_config(image, retarget);
        else add_data(image);
      end
    endfunction
  endclass

endpackage
