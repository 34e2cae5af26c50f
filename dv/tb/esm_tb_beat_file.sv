// Expected stream beats

class esm_beat_file #(
    int TUSER_W = 1,
    int TKEEP_W = 1,
    int TDATA_W = 1
);
  logic [TUSER_W-1:0] tuser[$];
  logic [TKEEP_W-1:0] tkeep[$];
  logic tlast[$];
  logic [TDATA_W-1:0] tdata[$];

  // Read one beat per line (TUSER, TKEEP, TLAST and TDATA in hex) in file order
  function bit read(string path, string who);
    int fd = $fopen(path, "r");
    string line;
    int number = 0;
    if (fd == 0) begin
      $display("%s: cannot open %s", who, path);
      return 0;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      logic [TUSER_W-1:0] user;
      logic [TKEEP_W-1:0] keep;
      logic [3:0] last;
      logic [TDATA_W-1:0] data;
      number++;
      if ($sscanf(line, "%h %h %h %h", user, keep, last, data) != 4) begin
        $display("%s: %s:%0d: unparsed line", who, path, number);
        $fclose(fd);
        return 0;
      end
      tuser.push_back(user);
      tkeep.push_back(keep);
      tlast.push_back(last[0]);
      tdata.push_back(data);
    end
    $fclose(fd);
    return 1;
  endfunction
endclass
