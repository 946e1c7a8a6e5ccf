// Testbench entry

#include <cstdio>
#include <cstring>
#include <string>

#include "tb_env.h"

int main(int argc, char** argv) {
  std::string test = "smoke";
  std::string name;
  for (int i = 1; i < argc; ++i) {
    if (std::strncmp(argv[i], "+test=", 6) == 0) test = argv[i] + 6;
    if (std::strncmp(argv[i], "+name=", 6) == 0) name = argv[i] + 6;
  }
  if (name.empty()) name = test + "_" + tb::CFG.name;
  tb::TestFn fn = tb::find_test(test);
  if (fn == nullptr) {
    std::printf("unknown test %s\nFAIL %s\n", test.c_str(), name.c_str());
    return 1;
  }
  tb::Env env(argc, argv, name);
  const bool passed = fn(env);
  if (!passed && env.ok()) env.error("test returned failure");
  return env.finish();
}
