// Line-oriented driver of the model's codecs for the Python cross-checks
//
//   bch3 BITS | bch2 BITS    component word, one 0/1 character per position
//   state3 HEX | state2 HEX  raw component state
//   rsenc HEX                239 message bytes, answers the 255-byte codeword
//   rsdec HEX                255 received bytes
#include <cstdio>
#include <iostream>
#include <sstream>
#include <string>
#include <vector>

#include "dsn_model.h"

using namespace dsn;

namespace {

std::string to_hex(const uint8_t* bytes, int count) {
  static const char* digits = "0123456789abcdef";
  std::string s;
  for (int i = 0; i < count; ++i) {
    s += digits[bytes[i] >> 4];
    s += digits[bytes[i] & 15];
  }
  return s;
}

bool from_hex(const std::string& s, std::vector<uint8_t>& out) {
  if (s.size() % 2) return false;
  out.clear();
  for (size_t i = 0; i < s.size(); i += 2) {
    unsigned v = 0;
    if (std::sscanf(s.substr(i, 2).c_str(), "%2x", &v) != 1) return false;
    out.push_back(static_cast<uint8_t>(v));
  }
  return true;
}

std::string result_text(const BchResult& r) {
  std::string s = to_string(r.status);
  for (int i = 0; i < r.count; ++i) s += " " + std::to_string(r.position[i]);
  return s;
}

}  // namespace

int main() {
  std::string line;
  while (std::getline(std::cin, line)) {
    std::istringstream in(line);
    std::string cmd, arg;
    in >> cmd >> arg;
    if (cmd.empty()) continue;
    if (cmd == "bch3" || cmd == "bch2") {
      const BchCodec& code = cmd == "bch3" ? BchCodec::production() : BchCodec::formal();
      if (static_cast<int>(arg.size()) != code.length()) {
        std::cout << "error length\n";
        continue;
      }
      std::vector<uint8_t> bits(code.length());
      for (int p = 0; p < code.length(); ++p) bits[p] = arg[p] == '1';
      const uint32_t st = code.state(bits);
      char buf[16];
      std::snprintf(buf, sizeof(buf), "%08x", st);
      std::cout << buf << " " << result_text(code.decode(st)) << "\n";
    } else if (cmd == "state3" || cmd == "state2") {
      const BchCodec& code = cmd == "state3" ? BchCodec::production() : BchCodec::formal();
      const uint32_t st = static_cast<uint32_t>(std::stoul(arg, nullptr, 16));
      std::cout << result_text(code.decode(st)) << "\n";
    } else if (cmd == "rsenc") {
      std::vector<uint8_t> msg;
      if (!from_hex(arg, msg) || msg.size() != static_cast<size_t>(kRsK)) {
        std::cout << "error length\n";
        continue;
      }
      uint8_t cw[kRsN] = {};
      for (int n = 0; n < kRsK; ++n) cw[n] = msg[n];
      RsCodec::instance().encode(cw);
      std::cout << to_hex(cw, kRsN) << "\n";
    } else if (cmd == "rsdec") {
      std::vector<uint8_t> rx;
      if (!from_hex(arg, rx) || rx.size() != static_cast<size_t>(kRsN)) {
        std::cout << "error length\n";
        continue;
      }
      const RsResult r = RsCodec::instance().decode(rx.data());
      std::cout << (r.ok ? "ok " : "fail ") << (r.ok ? r.count : -1) << " " << to_hex(rx.data(), kRsN) << "\n";
    } else {
      std::cout << "error command\n";
    }
    std::cout.flush();
  }
  return 0;
}
