// Cover points of the top-level tests

class esm_cover;
  longint hits[string];
  string slot_points[$][$];
  string path;

  // Points of every slot from the model's list, and an empty result file
  function bit load(string folder);
    int fd;
    string line;
    path = {folder, "/cover.txt"};
    fd = $fopen(path, "w");
    if (fd == 0) return 0;
    $fdisplay(fd, "result incomplete");
    $fclose(fd);
    fd = $fopen({folder, "/cover_slots.txt"}, "r");
    if (fd == 0) begin
      $display("cover: cannot read %s/cover_slots.txt", folder);
      return 0;
    end
    while ($fgets(line, fd) > 0) begin
      int index;
      string name;
      if ($sscanf(line, "%d %s", index, name) != 2) continue;
      while (slot_points.size() <= index) begin
        string none[$];
        slot_points.push_back(none);
      end
      slot_points[index].push_back(name);
    end
    $fclose(fd);
    return 1;
  endfunction

  function void hit(string name);
    if (!hits.exists(name)) hits[name] = 0;
    hits[name]++;
  endfunction

  // Count the descriptor points of a slot that was played
  function void slot_played(int index);
    if (index >= slot_points.size()) return;
    for (int i = 0; i < slot_points[index].size(); i++) hit(slot_points[index][i]);
  endfunction

  // Write the hit counts of a passing test
  function void write();
    int fd = $fopen(path, "w");
    if (fd == 0) begin
      $display("cover: ERROR cannot write %s", path);
      return;
    end
    $fdisplay(fd, "result pass");
    foreach (hits[name]) $fdisplay(fd, "%s %0d", name, hits[name]);
    $fclose(fd);
    $display("cover: %0d points hit, written to %s", hits.size(), path);
  endfunction
endclass
